// Command unit checkers
