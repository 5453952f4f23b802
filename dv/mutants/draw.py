#!/usr/bin/env python3

import hashlib
import os
import re
import subprocess
import sys
import tempfile

# control and datapath rows of each unit, 15 and 15 in all
SHARES = {
    "ppl_cmd": (2, 1), "ppl_map": (2, 2), "ppl_wbuf": (2, 2), "ppl_jrnl": (2, 2),
    "ppl_blk": (1, 2), "ppl_gc": (1, 1), "ppl_fop": (2, 1), "ppl_nrg": (1, 2),
    "ppl_dump": (1, 1), "ppl_rcv": (1, 0), "ppl_csr": (0, 1),
}
TESTS = {"ppl_cmd": "map"}
SEED = "pipal-plp mutants"
TABLE = "dv/mutants/mutants.tsv"
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\twaiver"
LHS = re.compile(r"^(?:assign\s+)?((?:\w+(?:\[[^\]]*\])*\.?)+)\s*<?=\s*")
CONTROL_NAME = re.compile(r"(valid|ready|state|grant|_en$|enable|busy|full|empty|stall|lock|hit|fire)", re.I)

# fault operators, tried in this order
COMPARE = [("==", "!="), ("!=", "=="), ("<=", "<"), (">=", ">"), ("<", "<="), (">", ">=")]
LOGIC = [("&&", "||"), ("||", "&&"), ("1'b1", "1'b0"), ("1'b0", "1'b1"), ("'0", "'1"), ("'1", "'0")]


def random_source(tag):
    # a seeded byte stream makes every shuf call reproducible
    handle = tempfile.NamedTemporaryFile(delete=False)
    for block in range(16384):
        handle.write(hashlib.sha256(f"{SEED}:{tag}:{block}".encode()).digest())
    handle.close()
    return handle.name


def shuf(items, tag, count=None):
    source = random_source(tag)
    command = ["shuf", f"--random-source={source}"] + (["-n", str(count)] if count else [])
    out = subprocess.run(command, input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    os.unlink(source)
    return out.stdout.splitlines()


def outside_brackets(body):
    depth, keep = 0, []
    for char in body:
        depth += char == "["
        keep.append(depth == 0)
        depth -= char == "]"
    return keep


def faults(code, rhs_start, single_bit, enum):
    head, body = code[:rhs_start], code[rhs_start:]
    keep = outside_brackets(body)
    found = []

    def put(start, end, new):
        if keep[start]:
            found.append(head + body[:start] + new + body[end:])

    for old, new in COMPARE + LOGIC:
        pattern = re.escape(old) if old[0] in "'1&|" else r"(?<![<>=!])" + re.escape(old) + r"(?![<>=])"
        for hit in re.finditer(pattern, body):
            put(hit.start(), hit.end(), new)
    for hit in re.finditer(r"([+-]) (1'b1|1)\b", body):
        put(hit.start(), hit.end(), ("- " if hit.group(1) == "+" else "+ ") + hit.group(2))
    for hit in re.finditer(r" [+-] [A-Za-z_][\w.]*(\[[^\]]*\])?(?=[;) ])", body):
        put(hit.start(), hit.end(), "")
    for hit in re.finditer(r"(?<![\w'\[:])(\d+'d)?(\d+)\b(?![\]'])", body):
        put(hit.start(2), hit.end(2), str(int(hit.group(2)) + 1))
    inner = re.match(r"^((?:end else )?if \()(.*)(\) begin)$", code)
    if inner:
        found.append(f"{inner.group(1)}!({inner.group(2)}){inner.group(3)}")
    if rhs_start and body.endswith(";") and not re.match(r"^[\d'][\w']*;$", body) and not enum:
        if single_bit:
            found.append(f"{head}!({body[:-1]});")
        found.append(f"{head}'0;")
    return [fault for fault in found if fault != code]


def candidates(path):
    lines = open(path).read().splitlines()
    single = set(re.findall(r"^\s*(?:input|output)?\s*logic\s+(\w+)\s*[,;]?$", "\n".join(lines), re.M))
    enums = set(re.findall(r"^\s*\w+_e\s+(\w+)", "\n".join(lines), re.M))
    pools = {"control": [], "datapath": []}
    block_indent = None
    in_assign = False
    for number, text in enumerate(lines, 1):
        indent = len(text) - len(text.lstrip())
        code = text.strip()
        if block_indent is not None and indent <= block_indent and code and not code.startswith("end"):
            block_indent = None
        if re.match(r"always_(ff|comb)\b.*begin$", code):
            block_indent = indent
            continue
        if code.startswith("assign "):
            in_assign = True
        inside = in_assign or (block_indent is not None and indent > block_indent)
        if in_assign and code.endswith(";"):
            in_assign = False
        if not inside or re.match(r"(for|case|end|default|begin)\b", code) or re.search(r"\$|rst_n|//", code):
            continue
        target = LHS.match(code)
        name = re.findall(r"\w+", target.group(1))[-1] if target else ""
        single_bit = name in single and "[" not in target.group(1)
        comparison = re.search(r"[=!]=|[^<]<[^=<]|[^>=]>[^=>]|<=.*<=", code[target.end() if target else 0 :])
        control = not target or single_bit or CONTROL_NAME.search(name) or comparison
        found = faults(code, target.end() if target else 0, single_bit, name in enums)
        if found:
            pools["control" if control else "datapath"].append((number, code, found))
    return pools


# one more row of a unit and class, for a row whose line is gone; ids are never reused
def draw_again(rows, table, unit, kind, next_id):
    name = unit.removeprefix("ppl_")
    files = [f for f in open(f"rtl/{name}/{unit}.f").read().split() if "/" not in f and not f.endswith("_pkg.sv")]
    taken = {f"{row[2]}:{row[3]}" for row in table}
    pool = {}
    for file in files:
        for number, text, found in candidates(f"rtl/{name}/{file}")[kind]:
            key = f"rtl/{name}/{file}:{number}"
            if key not in taken:
                pool[key] = (text, found)
    key = shuf(sorted(pool), f"{unit}:{kind}:again:{next_id}", 1)[0]
    text, found = pool[key]
    file, line = key.split(":")
    rows.append("\t".join([str(next_id), unit, file, line, kind, text, shuf(found, key, 1)[0], TESTS.get(unit, name), "-"]))


def main():
    rows = open(TABLE).read().splitlines() if os.path.exists(TABLE) else [HEADER]
    table = [row.split("\t") for row in rows[1:] if row and not row.startswith("#")]
    drawn = {row[1] for row in table}
    next_id = 1 + max([int(row[0]) for row in table] + [0])
    if sys.argv[1:2] == ["--again"]:
        draw_again(rows, table, sys.argv[2], sys.argv[3], next_id)
        open(TABLE, "w").write("\n".join(rows) + "\n")
        return
    for unit in sys.argv[1:]:
        name = unit.removeprefix("ppl_")
        test = TESTS.get(unit, name)
        if unit in drawn:
            sys.exit(f"{unit} is already in the table; a later draw only adds units")
        listing = f"rtl/{name}/{unit}.f"
        if not os.path.exists(listing) or not os.path.isdir(f"dv/unit/{test}"):
            sys.exit(f"{unit} has no RTL or no test {test}")
        if subprocess.run(["make", "--no-print-directory", "test", f"T={test}"]).returncode:
            sys.exit(f"{unit}: test {test} does not pass, so it cannot join")
        files = [f for f in open(listing).read().split() if "/" not in f and not f.endswith("_pkg.sv")]
        pools = {"control": {}, "datapath": {}}
        for file in files:
            for kind, entries in candidates(f"rtl/{name}/{file}").items():
                for number, text, found in entries:
                    pools[kind][f"rtl/{name}/{file}:{number}"] = (text, found)
        for kind, count in zip(("control", "datapath"), SHARES[unit]):
            for key in shuf(sorted(pools[kind]), f"{unit}:{kind}", count) if count else []:
                text, found = pools[kind][key]
                new = shuf(found, key, 1)[0]
                file, line = key.split(":")
                rows.append("\t".join([str(next_id), unit, file, line, kind, text, new, test, "-"]))
                next_id += 1
    open(TABLE, "w").write("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
