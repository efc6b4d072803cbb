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
    (r"\+ 1(?![\w'])", "+ 2"),
    (r"- 1(?![\w'])", "- 2"),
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


# Named groups of files, each with an optional filter on the line text and the test of each file
GROUPS = {
    "window": (["rtl/feed/mld_feed_win*.v", "rtl/cse/mld_cse_win*.v"], None),
    "vpu_window": (["rtl/vpu/mld_vpu_wgt.v", "rtl/vpu/mld_vpu_wmac.v", "rtl/vpu/mld_vpu_wchk.v",
                    "rtl/vpu/mld_vpu_win.v"], None),
    "vpu_parity": (["rtl/vpu/mld_vpu_wpar.v"], None),
    "shadow": (["rtl/saf/mld_saf_sh_*.v"], None),
    "duplicate": (["rtl/*/*.v"], r"_dup(_n)?(_q)?\b"),
    "strobe": (["rtl/dma/mld_dma_w.v", "rtl/dma/mld_dma_agen.v"], r"strb|run_pos|run_beat|pos_next|run_per|lanes|pattern"),
    "tile_end": (["rtl/chk/mld_chk_walk.v", "rtl/chk/mld_chk_tend.v", "rtl/chk/mld_chk_dump.v"], None),
}
GROUP_EXCLUDE = ("rtl/saf/mld_saf.v", "rtl/saf/mld_saf_shadow.v", "rtl/top/")
FILE_TEST = {
    "rtl/feed/mld_feed_win": "feed_win", "rtl/cse/mld_cse_win": "feed_win",
    "rtl/saf/mld_saf_sh_slot": "chk_unit", "rtl/saf/mld_saf_sh_issue": "cmd_unit",
    "rtl/saf/mld_saf_sh_tend": "vpu_unit",
}


def lines_of(paths, pattern=None):
    rows = []
    for path in paths:
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            stripped = code.strip()
            if not stripped or stripped.startswith(("input", "output", "wire", "reg", "localparam", "parameter", "`", "module", "end", ".")):
                continue
            if pattern and not re.search(pattern, code):
                continue
            if mutable(code):
                rows.append(f"{path}:{number}")
    return rows


def candidates(units):
    return lines_of([path for unit in sorted(units) for path in sorted(pathlib.Path("rtl", unit).glob("*.v"))])


def group_candidates(name):
    globs, pattern = GROUPS[name]
    paths = sorted({path for glob in globs for path in pathlib.Path(".").glob(glob)
                    if not str(path).startswith(GROUP_EXCLUDE)})
    return lines_of(paths, pattern)


def test_of(path):
    for prefix, test in FILE_TEST.items():
        if path.startswith(prefix):
            return test
    return UNIT_TEST[pathlib.Path(path).parts[1]]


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
        return [(code[:match.end()], False), (code[match.end():], True)]
    if code.lstrip().startswith("assign"):
        head, sep, tail = code.partition("=")
        return [(head + sep, False), (tail, True)]
    if code.lstrip().startswith("if"):
        # Protect the assignment of a statement that follows the condition on the same line
        depth = 0
        for index, char in enumerate(code):
            depth += (char == "(") - (char == ")")
            if char == ")" and depth == 0:
                statement = code[index + 1:]
                match = ASSIGN.match(statement)
                if match:
                    return [(code[:index + 1], True), (statement[:match.end()], False),
                            (statement[match.end():], True)]
                break
    return [(code, True)]


def mutable(code):
    return any(re.search(pattern, text) for text, open_ in split_assignment(code) if open_ for pattern, _ in OPERATORS)


def mutate(location):
    path, number = location.rsplit(":", 1)
    text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
    code, _, comment = text.partition("//")
    parts = split_assignment(code)
    for pattern, replacement in OPERATORS:
        for index, (part, open_) in enumerate(parts):
            match = re.search(pattern, part) if open_ else None
            if match:
                changed = part[:match.start()] + replacement + part[match.end():]
                new = "".join(p for p, _ in parts[:index]) + changed + "".join(p for p, _ in parts[index + 1:])
                return text.strip(), (new + ("//" + comment if comment else "")).strip()
    return None


def main():
    # Either a count split between control and datapath units, or GROUP:COUNT pairs
    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    used = {"\t".join(row.split("\t")[1:3]) for row in existing}
    picked = []
    if len(sys.argv) > 1 and ":" in sys.argv[1]:
        for request in sys.argv[1:]:
            name, share = request.split(":")
            pool = [row for row in group_candidates(name) if "\t".join(row.rsplit(":", 1)) not in used]
            print(f"[mutants] group {name}: {len(pool)} candidate lines, drawing {share}")
            picked += draw(pool, int(share))
    else:
        count = int(sys.argv[1]) if len(sys.argv) > 1 else 30
        for units, share in ((CONTROL, count // 2), (DATAPATH, count - count // 2)):
            pool = [row for row in candidates(units) if "\t".join(row.rsplit(":", 1)) not in used]
            picked += draw(pool, share)
    lines = existing[:]
    # Number past the highest id, because rows leave the table and a row may span several lines
    next_id = max((int(row.split("\t")[0][1:]) for row in existing), default=0) + 1
    for location in picked:
        change = mutate(location)
        if change is None:
            continue
        path, number = location.rsplit(":", 1)
        lines.append("\t".join([f"M{next_id:02d}", path, number, change[0], change[1], test_of(path)]))
        next_id += 1
    header = "id\tfile\tline\told\tnew\ttest"
    TABLE.write_text("\n".join([header] + lines) + "\n")
    print(f"[mutants] table holds {len(lines)} rows")


if __name__ == "__main__":
    main()
