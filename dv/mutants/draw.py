#!/usr/bin/env python3
# Mutant line draw

import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv/mutants"
TABLE = HERE / "table.tsv"

IF_LINE = re.compile(r"^((?:end\s+)?(?:else\s+)?if\s*\()(.*)$")
ASSIGN = re.compile(r"^((?:assign\s+)?(?:[\w']+\s*:\s*)?(\{[^}]*\}|[A-Za-z_]\w*)(?:\s*\[[^\]]*\])*\s*<?=\s*)([^=].*);$")
CONTROL = {"valid", "ready", "en", "enable", "state", "fire", "grant", "req", "ack", "done", "busy", "stall",
           "hold", "pend", "pending", "full", "empty", "pick", "allow", "start", "stop", "mode", "wait", "retry",
           "credit", "credits", "count", "cnt", "ptr", "kill", "flush", "lock", "open", "block", "own", "last"}
OPERAND = re.compile(r"\s*[!~]*\s*(\([^()]*(?:\([^()]*\)[^()]*)*\)|\{[^{}]*\}|[\w'`.]+(?:\s*\[[^\]]*\])*)")


def units():
    rows = {}
    for line in (HERE / "units.tsv").read_text().splitlines():
        if line and not line.startswith("#"):
            unit, bench, flist, _, share, control, sources = line.split("\t")
            files = sorted({p for pattern in sources.split() for p in ROOT.glob(pattern)})
            rows[unit] = (bench, flist, int(share), int(control), files)
    return rows


# Cut a statement into head, mutable region and tail
def split(text):
    code = text.split("//", 1)[0].rstrip()
    match = IF_LINE.match(code)
    if match:
        depth = 1
        for end, char in enumerate(match.group(2)):
            depth += {"(": 1, ")": -1}.get(char, 0)
            if depth == 0:
                rest = match.group(2)
                return match.group(1), rest[:end], rest[end:] + text[len(code):], True
        return None
    match = ASSIGN.match(code)
    if match:
        return match.group(1), match.group(3), ";" + text[len(code):], False
    return None


def is_control(text):
    if IF_LINE.match(text):
        return True
    words = [word for word in ASSIGN.match(text.split("//", 1)[0].rstrip()).group(2).split("_")
             if word not in ("s", "m", "reg", "next", "r", "q", "w", "")]
    return bool(words) and words[-1] in CONTROL


# Fault operators, tried in this order from a rotating start
def swap(pattern, table):
    return lambda region, *_: re.sub(pattern, lambda m: table[m.group(0)], region, count=1)


def invert(region, is_if, control, *_):
    return "!(%s)" % region if is_if or control else region


def drop_term(region, *_):
    for match in re.finditer(r"(?<=[\w)\]}])\s*(&&|\|\||&|\|)(?![&|=])", region):
        term = OPERAND.match(region, match.end())
        if term:
            return region[:match.start()] + region[term.end():]
    return region


def off_by_one(region, *_):
    plain = re.sub(r"\[[^\]]*\]|\{\s*\([^{}]*\)\s*\{|\{\s*[\w`]+\s*\{", lambda m: " " * len(m.group(0)), region)
    match = re.search(r"(\d+)'([bdh])([0-9a-fA-F_]+)\b", plain) or re.search(r"(?<![\w'`])()()()(\d+)\b", plain)
    if not match:
        return region
    if len(match.groups()) == 4:
        return region[:match.start()] + str(int(match.group(4)) + 1) + region[match.end():]
    width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
    value = (int(digits, {"b": 2, "d": 10, "h": 16}[base]) + 1) % (1 << width)
    text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
    return region[:match.start()] + "%d'%s%s" % (width, base, text) + region[match.end():]


def stuck_at(region, is_if, control, serial, _):
    values = ("1'b0", "1'b1") if is_if else ("'0", "'1")
    digits = re.sub(r"\d+'[bdh]|\{\s*\(?[\w`\s-]+\)?\s*\{|[{}\s]|^'", "", region)
    if digits and set(digits) <= {"0"}:
        return values[1]
    if digits and set(digits) <= {"1"} or digits.lower() == "f" * len(digits) and digits:
        return values[0]
    return values[serial % 2]


def reg_next(region, is_if, control, serial, source):
    for match in re.finditer(r"\b(\w+)_(reg|next)\b", region):
        other = match.group(1) + ("_next" if match.group(2) == "reg" else "_reg")
        if re.search(r"\b%s\b" % other, source):
            return region[:match.start()] + other + region[match.end():]
    return region


OPERATORS = [
    ("invert", invert),
    ("eq-ne", swap(r"==(?!=)|!=(?!=)", {"==": "!=", "!=": "=="})),
    ("lt-le", swap(r"(?<![<>])(<=|>=|<|>)(?![<>=])", {"<": "<=", "<=": "<", ">": ">=", ">=": ">"})),
    ("and-or", swap(r"&&|\|\||(?<![&|~^])[&|](?![&|=])", {"&&": "||", "||": "&&", "&": "|", "|": "&"})),
    ("drop-term", drop_term),
    ("off-by-one", off_by_one),
    ("stuck-at", stuck_at),
    ("reg-next", reg_next),
]


def mutate(text, control, serial, source):
    head, region, tail, is_if = split(text)
    for step in range(len(OPERATORS)):
        name, operator = OPERATORS[(serial + step) % len(OPERATORS)]
        new = operator(region, is_if, control, serial, source)
        if new != region:
            return name, head + new + tail
    return None


def candidates(files):
    found = []
    for path in files:
        source = path.read_text()
        lines = [line.strip() for line in source.splitlines()]
        for number, text in enumerate(lines, 1):
            if text.startswith("//") or lines.count(text) != 1 or not split(text):
                continue
            control = is_control(text)
            found.append((path.relative_to(ROOT).as_posix(), number, text, control, source))
    return found


def shuffled(items, unit):
    keys = "\n".join("%s:%d" % (item[0], item[1]) for item in items) + "\n"
    order = subprocess.run(["bash", "-c", "shuf --random-source=<(yes tcb-mutants-%s)" % unit],
                           input=keys, capture_output=True, text=True, check=True).stdout.split()
    index = {"%s:%d" % (item[0], item[1]): item for item in items}
    return [index[key] for key in order]


def main():
    table = TABLE.read_text() if TABLE.exists() else ""
    rows = [line.split("\t") for line in table.splitlines() if line and not line.startswith("#")]
    serial = max([int(number) for number in re.findall(r"^#?\s*M(\d+)\t", table, re.M)] + [0])
    added = []
    for unit, (bench, flist, share, control, files) in units().items():
        lines = candidates(files)
        print("%-13s %4d statement lines, share %d (%d control)" % (unit, len(lines), share, control))
        if unit not in sys.argv[1:]:
            continue
        if not files:
            sys.exit("draw: %s has no sources yet" % unit)
        # Draw the control lines, then the datapath lines
        for want_control, wanted in ((True, control), (False, share - control)):
            kind = "control" if want_control else "data"
            have = sum(1 for row in rows + added if row[1] == unit and row[2] == kind)
            pool = [item for item in lines if item[3] == want_control and item[2] not in table]
            for path, number, text, _, source in shuffled(pool, unit):
                if have >= wanted:
                    break
                result = mutate(text, want_control, serial, source)
                if not result:
                    continue
                serial += 1
                have += 1
                added.append(["M%02d" % serial, unit, kind, path, str(number),
                              "%s %s" % (bench, flist), result[0], text, result[1], ""])
            if have < wanted:
                sys.exit("draw: %s has only %d %s lines" % (unit, have, kind))
    with TABLE.open("a") as handle:
        for row in added:
            handle.write("\t".join(row) + "\n")
            print("draw: %s %s %s:%s %s" % (row[0], row[6], row[3], row[4], row[8]))
    print("draw: %d rows added" % len(added))


if __name__ == "__main__":
    main()
