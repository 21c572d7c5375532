#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
COLUMNS = ["id", "file", "line", "class", "old", "new", "test", "status"]
CONTROL = {
    "valid", "ready", "req", "grant", "accept", "drop", "err", "en", "last", "closed", "busy",
    "full", "empty", "urgent", "commit", "head", "tag", "state", "count",
}
KEYWORDS = {
    "if", "else", "begin", "end", "case", "casez", "endcase", "default", "assign", "always",
    "posedge", "negedge", "or", "and", "not",
}
NOT_LOGIC = re.compile(
    r"^((input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|function|"
    r"endfunction|task|endtask|generate|endgenerate|initial|for|always)\b|[`.)#])")
IDENTIFIER = re.compile(r"(?<!['\w$])[A-Za-z_][\w$]*")
FALLBACK_TEST = "tb/random/small/1"


# OPERATORS

def read_operators(path=HERE / "operators.txt"):
    operators = []
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            fields = re.split(r"\s{2,}", line.strip())
            operators.append((re.compile(fields[0]), fields[1], "".join(fields[2:])))
    return operators


def compare_positions(code, pattern):
    """Yields matches of pattern that are comparisons, not the nonblocking assignment of the line."""
    depth, assigned, index = 0, False, 0
    matches = {m.start(): m for m in pattern.finditer(code)}
    while index < len(code):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif index in matches:
            if depth > 0 or assigned:
                yield matches[index]
            assigned = True
            index += 1
        elif char == "=" and code[index - 1:index] not in ("=", "!", "<", ">") and \
                code[index + 1:index + 2] != "=":
            assigned = True
        index += 1


def condition_end(code, start):
    """Index of the parenthesis that closes the one before start, or None."""
    depth = 1
    for index in range(start, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return index
    return None


def mutate(line, operators):
    """Returns the line with the first operator that matches applied, or None."""
    code, comment = split_comment(line)
    for pattern, replacement, kind in operators:
        if kind == "compare":
            match = next(compare_positions(code, pattern), None)
        else:
            match = pattern.search(code)
        if match and kind == "condition":
            end = condition_end(code, match.end())
            if end is not None:
                return code[:match.end()] + "!(" + code[match.end():end] + ")" + code[end:] + comment
        elif match:
            new = code[:match.start()] + match.expand(replacement) + code[match.end():]
            return new + comment
    return None


def split_comment(line):
    position = line.find("//")
    return (line, "") if position < 0 else (line[:position], line[position:])


# CANDIDATE LINES

def candidates(path, operators):
    in_comment = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text
        if in_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_comment = False
        code = re.sub(r"/\*.*?\*/", "", code)
        if "/*" in code:
            code, in_comment = code.split("/*", 1)[0], True
        code = split_comment(code)[0].strip()
        if not code or NOT_LOGIC.match(code) or re.search(r":\s*g_\w+", code):
            continue
        # A replicated constant assigned in a combinational block is nearly always a default
        # that the lines below overwrite, so its mutant would be equivalent.
        if re.fullmatch(r"[\w\[\]+*:\s]+=\s*\{.*\{\s*1'b[01]\s*\}\s*\};", code):
            continue
        names = [n for n in IDENTIFIER.findall(code) if n not in KEYWORDS]
        signals = [n for n in names if not n.isupper() and n not in ("clk", "rst_n")]
        if not signals:
            continue
        new = mutate(text.strip(), operators)
        if new is None:
            continue
        parts = {p for n in signals for p in n.lower().split("_")}
        kind = "control" if parts & CONTROL else "data"
        yield number, kind, text.strip(), new


def unit_test(file):
    """The unit test of the file's unit: the unit of the same name, else the narrowest other
    unit test that compiles the file (a part split off a unit), else the top-level test."""
    units = []
    for files in sorted(Path("dv/unit").glob("*/files.f")):
        words = files.read_text().split()
        if (files.parent / "configs").is_file() and file in words:
            rtl_count = sum(w.startswith("rtl/") for w in words)
            same = files.parent.name == Path(file).stem.removeprefix("dvr_")
            if same or files.parent.name != "top":
                units.append((not same, rtl_count, files.parent))
    if not units:
        return FALLBACK_TEST
    unit_dir = min(units)[2]
    configs = [w for w in (unit_dir / "configs").read_text().split() if not w.startswith("#")]
    if not configs:
        return FALLBACK_TEST
    return f"unit/{unit_dir.name}/{'small' if 'small' in configs else configs[0]}"


# TABLE

def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        fields = line.split("\t")
        if not line.strip() or line.startswith("#") or fields[0] == "id":
            continue
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def added_lines(file, since):
    """Line numbers of file that are new or changed since the commit since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", file], capture_output=True,
                          text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def shuffle(lines):
    result = subprocess.run(["bash", "-c", "shuf --random-source=<(yes dravite)"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--since", help="draw only lines new or changed since this commit")
    args = parser.parse_args()

    operators = read_operators()
    rows = read_table(args.table)
    taken = {(r["file"], " ".join(r["old"].split())) for r in rows}
    units_taken = {Path(r["file"]).stem for r in rows}

    pool = {}
    for path in sorted(Path("rtl").glob("dvr_*.v")):
        file = path.as_posix()
        fresh = added_lines(file, args.since) if args.since else None
        for number, kind, old, new in candidates(path, operators):
            if fresh is not None and number not in fresh:
                continue
            if (file, " ".join(old.split())) not in taken:
                pool[f"{file}:{number}"] = (file, number, kind, old, new)
    if not pool:
        sys.exit("no candidate lines in rtl/dvr_*.v")
    order = shuffle(sorted(pool))

    # Spread first: one line of every unit without a row, then fill each class in shuffled order.
    quota = {"control": args.count // 2, "data": args.count - args.count // 2}
    chosen = []
    for unit in dict.fromkeys(Path(pool[key][0]).stem for key in order):
        if unit in units_taken:
            continue
        pick = next((k for k in order if Path(pool[k][0]).stem == unit and quota[pool[k][2]] > 0), None)
        if pick:
            chosen.append(pick)
            quota[pool[pick][2]] -= 1
    for key in order:
        if key not in chosen and quota[pool[key][2]] > 0:
            chosen.append(key)
            quota[pool[key][2]] -= 1
    if any(quota.values()):
        print(f"warning: too few candidate lines, short by {quota}", file=sys.stderr)

    numbers = [int(r["id"].lstrip("m")) for r in rows if r["id"].lstrip("m").isdigit()]
    next_id = max(numbers, default=0) + 1
    new_rows = []
    for key in sorted(chosen, key=lambda k: (pool[k][0], pool[k][1])):
        file, number, kind, old, new = pool[key]
        new_rows.append([f"m{next_id:02d}", file, str(number), kind, old, new, unit_test(file), ""])
        next_id += 1

    with open(args.table, "a") as out:
        if not rows and (not args.table.exists() or args.table.stat().st_size == 0):
            out.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            out.write("\t".join(row) + "\n")
    print(f"{len(new_rows)} rows added to {args.table}")


if __name__ == "__main__":
    main()
