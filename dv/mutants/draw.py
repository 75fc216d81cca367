#!/usr/bin/env python3
"""Draw one unit's share of mutants and append it to mutants.tsv."""

import argparse
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "mutants.tsv"
SEED = HERE / "seed"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "test", "old", "new"]
BANNER = ("# Deliberate test bugs. run.sh applies each row to a scratch copy of rtl/ and dv/, "
          "and none of them is ever part of the product.")

# Operators, in a fixed order
OPERATORS = [
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("lt_to_le", r" < ", " <= "),
    ("le_to_lt", r" <= ", " < "),
    ("gt_to_ge", r" > ", " >= "),
    ("ge_to_gt", r" >= ", " > "),
    ("plus_to_minus", r" \+ ", " - "),
    ("minus_to_plus", r" - ", " + "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("fill_zero_to_ones", r"(?<![\w)'])'0(?![\w'])", "'1"),
    ("fill_ones_to_zero", r"(?<![\w)'])'1(?![\w'])", "'0"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~(?![&|^])", ""),
    ("bitor_to_bitand", r"(?<![|&])\|(?![|&=])", "&"),
    ("bitand_to_bitor", r"(?<![&|])&(?![&|=])", "|"),
    ("xor_to_or", r"(?<![~^])\^(?![~=])", "|"),
]

CONDITION = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?(?:unique\s+|priority\s+)?(?:if|while|case)\s*\(")
ASSIGNMENT = re.compile(r"^\s*(?:\w+\s*:\s*)?(?:assign\s+)?(?P<lhs>[\w.\[\]+\-*:'$()]+)\s*"
                        r"(?P<op><=|[|&^+\-]?=)(?!=)\s*")
ELABORATION = re.compile(r"^\s*(?:localparam|parameter|for\s*\(|genvar|typedef|module|import|function|`)")
GENERATE_BLOCK = re.compile(r"begin\s*:\s*\w+\s*$")
DECLARATION = re.compile(
    r"^\s*(?:(?:input|output|inout)\s+)?(?P<type>[A-Za-z_][\w:]*)\s*"
    r"(?P<packed>(?:\[[^\]]*\]\s*)*)"
    r"(?P<names>[A-Za-z_]\w*\s*(?:\[[^\]]*\]\s*)*(?:,\s*[A-Za-z_]\w*\s*(?:\[[^\]]*\]\s*)*)*)"
    r"[;,]?\s*$")


def random_source(key):
    # shuf reads its randomness from a file, so we expand the seed and a key
    # into a fixed keystream, the recipe of the coreutils manual.
    stream = tempfile.NamedTemporaryFile(prefix="dhn_draw_", delete=False)
    seed = SEED.read_text().strip()
    subprocess.run(
        f"openssl enc -aes-256-ctr -md sha256 -nosalt -pass 'pass:{seed} {key}' "
        "< /dev/zero 2> /dev/null | head -c 1048576",
        shell=True, check=True, stdout=stream)
    stream.close()
    return stream.name


def shuffled(items, count, key):
    source = random_source(key)
    try:
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}"],
            input="".join(f"{item}\n" for item in items), text=True, check=True,
            capture_output=True)
    finally:
        Path(source).unlink()
    return result.stdout.splitlines()


def strip_comment(text):
    text = re.sub(r"/\*.*?\*/", "", text)
    return text.split("//", 1)[0].rstrip()


def closing_paren(text, start):
    depth = 0
    for position in range(start, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position + 1
    return len(text)


def declarations(lines):
    table = {}
    for text in lines:
        match = DECLARATION.match(strip_comment(text))
        if not match:
            continue
        kind = match["type"]
        if kind not in ("logic", "bit", "reg", "wire") and not re.search(r"(_e|_t|\bT)$", kind):
            continue
        for name in match["names"].split(","):
            name_match = re.match(r"\s*(\w+)\s*(.*)", name)
            table[name_match[1]] = {
                "enum": kind.endswith("_e"),
                "bit": kind in ("logic", "bit", "reg", "wire"),
                "packed": match["packed"].count("["),
                "unpacked": name_match[2].count("["),
            }
    return table


def lhs_is_control(lhs, decls):
    """Conditions, enables and state: one-bit signals and enum registers."""
    name = lhs.split(".")[-1]
    match = re.match(r"(\w+)((?:\[[^\]]*\])*)$", name)
    if not match or match[1] not in decls:
        return False
    decl = decls[match[1]]
    selects = re.findall(r"\[([^\]]*)\]", match[2])
    if decl["enum"]:
        return True
    if not decl["bit"]:
        return False
    if decl["packed"] == 0:
        return True
    bit_selects = selects[decl["unpacked"]:]
    return len(bit_selects) == decl["packed"] and all(":" not in s for s in bit_selects)


def swap_arms(text, start, end):
    """Every ?: whose arms both end on this line, with its arms swapped."""
    results = []
    for question in (m.start() for m in re.finditer(r"\?", text[start:end])):
        question += start
        depth, nest, colon = 0, 0, None
        for position in range(question + 1, end):
            char = text[position]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                depth -= 1
                if depth < 0:
                    break
            elif depth == 0 and char == "?":
                nest += 1
            elif depth == 0 and char == ":" and text[position - 1:position + 1] != "::" \
                    and text[position:position + 2] != "::":
                if nest == 0:
                    colon = position
                    break
                nest -= 1
        if colon is None:
            continue
        depth, finish = 0, None
        for position in range(colon + 1, end):
            char = text[position]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                depth -= 1
            if depth < 0 or (depth == 0 and char in ";,"):
                finish = position
                break
        if finish is None:
            continue
        first = text[question + 1:colon].strip()
        second = text[colon + 1:finish].strip()
        if first == second:
            continue
        new = text[:question] + f"? {second} : {first}" + text[finish:]
        results.append(("swap_arms", new))
    return results


def mutations(text, start, end):
    results = []
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, text[start:end]):
            left, right = start + match.start(), start + match.end()
            results.append((name, text[:left] + replacement + text[right:]))
    results += swap_arms(text, start, end)
    return results


def candidates(path):
    """Every line of one file that an operator applies to, with its kind."""
    lines = path.read_text().splitlines()
    decls = declarations(lines)
    found = []
    in_assertions = False
    reset_depth = 0
    open_kind = None
    for number, raw in enumerate(lines, start=1):
        text = strip_comment(raw)
        if re.match(r"\s*`ifndef\s+SYNTHESIS", text):
            in_assertions = True
        if in_assertions:
            in_assertions = not re.match(r"\s*`endif", text)
            continue
        if not text.strip() or "\t" in raw:
            continue

        # Reset branches are left out. A changed reset value either breaks
        # every test at once or, in a register qualified by a valid bit, is
        # equivalent.
        if reset_depth == 0 and re.search(r"\bif\s*\(\s*!\s*rst_n\w*\s*\)", text):
            reset_depth = 1
            continue
        if reset_depth:
            if re.match(r"\s*end\b", text) and reset_depth == 1:
                reset_depth = 0
            else:
                reset_depth += len(re.findall(r"\bbegin\b", text))
                reset_depth -= len(re.findall(r"\bend\b", text))
                continue

        # The span that may change, and the kind of the line
        span = None
        if open_kind:
            span, kind = (len(text) - len(text.lstrip()), len(text)), open_kind
        elif ELABORATION.match(text) or GENERATE_BLOCK.search(text):
            pass
        elif CONDITION.match(text):
            opening = text.index("(")
            span, kind = (opening, closing_paren(text, opening)), "control"
        elif (match := ASSIGNMENT.match(text)) and not match["lhs"].startswith("unused"):
            control = lhs_is_control(match["lhs"], decls)
            span, kind = (match.end(), len(text)), "control" if control else "data"
        elif match := re.match(r"\s*return\s+", text):
            span, kind = (match.end(), len(text)), "data"

        if span is None:
            open_kind = None
            continue
        open_kind = None if re.search(r"(;|\bbegin|\bend)$", text) else kind
        options = mutations(raw, *span)
        if options:
            found.append({"line": number, "kind": kind, "old": raw.strip(), "options": options})
    return found


def unit_tests(unit):
    """The unit's tests in declaration order, each with its testbench top."""
    makefile = ROOT / "dv" / "unit" / unit / "Makefile.inc"
    text = makefile.read_text()
    names = [n for line in re.findall(r"^TESTS\s*\+=\s*(.*)$", text, re.M) for n in line.split()]
    tops = dict(re.findall(r"^(\w+)_TOP\s*:=\s*(\w+)", text, re.M))
    return [(name, tops.get(name)) for name in names]


def catching_test(module, unit):
    """The first test whose testbench names the module, or else one of its parents."""
    rtl_files = sorted(ROOT.glob("rtl/*/*.sv"))
    level = {module}
    seen = set()
    while level:
        for scope in [unit] + sorted(p.name for p in (ROOT / "dv" / "unit").iterdir()):
            if not (ROOT / "dv" / "unit" / scope / "Makefile.inc").exists():
                continue
            for test, top in unit_tests(scope):
                bench = ROOT / "dv" / "unit" / scope / f"{top}.sv"
                if bench.exists() and any(
                        re.search(rf"\b{m}\b", bench.read_text()) for m in sorted(level)):
                    return test
        seen |= level
        level = {f.stem for f in rtl_files for m in level
                 if f.stem not in seen and re.search(rf"^\s*{m}\b|\b{m}::", f.read_text(), re.M)}
    return None


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", help="folder under rtl/, e.g. region")
    parser.add_argument("count", type=int, help="rows to add")
    parser.add_argument("--test", help="catching test for a unit without a testbench of its own")
    parser.add_argument("--files", nargs="+", metavar="FILE",
                        help="draw only in these files of the unit, by name (dhn_sf_banks.sv)")
    args = parser.parse_args()

    rows = read_table()
    taken = {(r["file"], int(r["line"])) for r in rows}

    # Candidate lines, outside rows already drawn
    pool = {"control": [], "data": []}
    paths = sorted((ROOT / "rtl" / args.unit).glob("*.sv"))
    if args.files:
        missing = set(args.files) - {p.name for p in paths}
        if missing:
            sys.exit(f"draw: no {', '.join(sorted(missing))} in rtl/{args.unit}")
        paths = [p for p in paths if p.name in args.files]
    for path in paths:
        relative = str(path.relative_to(ROOT))
        for candidate in candidates(path):
            if (relative, candidate["line"]) not in taken:
                candidate["file"] = relative
                candidate["module"] = path.stem
                pool[candidate["kind"]].append(candidate)

    # Keep the whole table at half control
    control_rows = sum(r["kind"] == "control" for r in rows)
    control_count = min(args.count, max(0, -(-(len(rows) + args.count) // 2) - control_rows))
    quota = {"control": control_count, "data": args.count - control_count}
    for kind, count in quota.items():
        if len(pool[kind]) < count:
            sys.exit(f"draw: {args.unit} has {len(pool[kind])} {kind} lines, {count} wanted")

    drawn = []
    for kind in ("control", "data"):
        keys = {f"{c['file']}:{c['line']}": c for c in pool[kind]}
        for key in shuffled(keys, quota[kind], f"{args.unit} {kind}"):
            drawn.append(keys[key])

    # Operator of each line
    next_id = 1 + max((int(r["id"][1:]) for r in rows), default=0)
    new_rows = []
    for candidate in sorted(drawn, key=lambda c: (c["file"], c["line"])):
        labels = [f"{i}" for i in range(len(candidate["options"]))]
        pick = int(shuffled(labels, 1, f"{candidate['file']}:{candidate['line']}")[0])
        operator, new = candidate["options"][pick]
        test = args.test or catching_test(candidate["module"], args.unit)
        if test is None:
            sys.exit(f"draw: no testbench reaches {candidate['module']}")
        new_rows.append({
            "id": f"m{next_id:02d}", "unit": args.unit, "file": candidate["file"],
            "line": str(candidate["line"]), "kind": candidate["kind"], "operator": operator,
            "test": test, "old": candidate["old"], "new": new.strip()})
        next_id += 1

    # Append only
    with TABLE.open("a") as table:
        if not rows and TABLE.stat().st_size == 0:
            table.write(BANNER + "\n" + "\t".join(COLUMNS) + "\n")
        for row in new_rows:
            line = "\t".join(row[c] for c in COLUMNS)
            table.write(line + "\n")
            print(line)


if __name__ == "__main__":
    main()
