#!/usr/bin/env python3
"""Draw mutant lines once with shuf and append them to the mutant table."""
import hashlib
import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
SEED = pathlib.Path("dv/mutants/seed.txt")

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![-=>])>(?![>=])", ">="),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "- 2"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![&|])\|(?![|])", "&"),
    (r"\+(?!\+)", "-"),
    (r"!(?!=)", ""),
]

# Units whose logic is mostly control, and the test that covers each unit
CONTROL = {"cmd", "rcv", "saf", "dma"}
DATAPATH = {"pea", "acc", "chk", "cse", "feed", "vpu", "spm"}
UNIT_TEST = {
    "pea": "pea_unit", "acc": "acc_unit", "chk": "chk_unit", "cse": "feed_unit",
    "feed": "feed_unit", "vpu": "vpu_unit", "spm": "spm_unit", "dma": "dma_unit",
    "cmd": "cmd_unit", "rcv": "rcv_unit", "saf": "saf_unit",
}


def candidates(units):
    rows = []
    for unit in sorted(units):
        for path in sorted(pathlib.Path("rtl", unit).glob("*.v")):
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = text.split("//")[0]
                stripped = code.strip()
                if not stripped or stripped.startswith(("input", "output", "wire", "reg", "localparam", "parameter", "`", "module", "end", ".")):
                    continue
                if mutable(code):
                    rows.append(f"{path}:{number}")
    return rows


def draw(rows, count):
    if not SEED.exists():
        # Build a fixed random source from a hash chain, so the draw can be repeated
        block = hashlib.sha256(b"malindang mutant draw").digest()
        chunks = []
        for _ in range(32768):
            block = hashlib.sha256(block).digest()
            chunks.append(block)
        SEED.write_bytes(b"".join(chunks))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={SEED}"],
                            input="\n".join(rows) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


ASSIGN = re.compile(r"^\s*[\w.\[\]{}:+\-*' ,]+?(<=|=)(?!=)")


def split_assignment(code):
    # Keep the target and the assignment operator out of reach of the operators
    match = ASSIGN.match(code)
    if match and not code.lstrip().startswith(("if", "for", "while", "case", "assign")):
        return code[:match.end()], code[match.end():]
    if code.lstrip().startswith("assign"):
        head, sep, tail = code.partition("=")
        return head + sep, tail
    return "", code


def mutable(code):
    _, rhs = split_assignment(code)
    return any(re.search(pattern, rhs) for pattern, _ in OPERATORS)


def mutate(location):
    path, number = location.rsplit(":", 1)
    text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
    code, _, comment = text.partition("//")
    head, rhs = split_assignment(code)
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, rhs)
        if match:
            new = head + rhs[:match.start()] + replacement + rhs[match.end():]
            return text.strip(), (new + ("//" + comment if comment else "")).strip()
    return None


def main():
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 30
    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    used = {"\t".join(row.split("\t")[1:3]) for row in existing}
    picked = []
    for units, share in ((CONTROL, count // 2), (DATAPATH, count - count // 2)):
        pool = [row for row in candidates(units) if "\t".join(row.rsplit(":", 1)) not in used]
        picked += draw(pool, share)
    lines = existing[:]
    next_id = len(existing) + 1
    for location in picked:
        change = mutate(location)
        if change is None:
            continue
        path, number = location.rsplit(":", 1)
        unit = pathlib.Path(path).parts[1]
        lines.append("\t".join([f"M{next_id:02d}", path, number, change[0], change[1], UNIT_TEST[unit]]))
        next_id += 1
    header = "id\tfile\tline\told\tnew\ttest"
    TABLE.write_text("\n".join([header] + lines) + "\n")
    print(f"[mutants] table holds {len(lines)} rows")


if __name__ == "__main__":
    main()
