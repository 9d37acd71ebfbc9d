#!/usr/bin/env python3
"""Mutant candidates, table rows and application."""

import csv
import re
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
FIELDS = ["id", "unit", "file", "line", "old", "new", "test", "waiver"]

SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|logic|wire|reg|bit|byte|int|integer|"
    r"longint|shortint|localparam|parameter|typedef|import|genvar|function|"
    r"endfunction|task|endtask|begin|end|else\s*begin|else$|always|for|generate|"
    r"endgenerate|case|unique|priority|endcase|default|`|\)|\$)"
)
END_OF_LOGIC = re.compile(r"\b(assert|assume|cover|property|sequence)\b|`ifn?def\s+(SYNTHESIS|FORMAL)")
CONTROL_NAME = re.compile(
    r"(state|valid|ready|req|ack|grant|busy|pending|full|empty|enable|_en\b|start|done|stall|last|first)",
    re.IGNORECASE,
)


def operators():
    rules = []
    for text in (HERE / "operators.txt").read_text().splitlines():
        if text and not text.startswith("#"):
            pattern, replacement = text.split("\t")
            rules.append((re.compile(pattern), replacement))
    return rules


def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index
    return len(text)


def region(code):
    """Span of a line that may take a fault, and whether it is control logic."""
    condition = re.match(r"^(end\s+)?(else\s+)?if\s*\(", code)
    if condition:
        start = condition.end() - 1
        return start, closing(code, start) + 1, True
    assignment = re.search(r"(?<![<>=!])(<=|=)(?!=)", code)
    if not assignment:
        return 0, len(code), "?" in code
    target = code[: assignment.start()]
    control = "?" in code or bool(CONTROL_NAME.search(target))
    return assignment.end(), len(code), control


def mutation(code, number, rules):
    start, end, control = region(code)
    span = code[start:end]
    applicable = [(pattern, new) for pattern, new in rules if pattern.search(span)]
    if not applicable:
        return None, control
    pattern, new = applicable[number % len(applicable)]
    return code[:start] + pattern.sub(new, span, count=1) + code[end:], control


def candidates(files, table):
    rules = operators()
    rows = read_table(table)
    drawn = {(row["file"], row["line"]) for row in rows}
    # A drawn line that edits have moved is still known by its text
    drawn_text = {(row["file"], row["old"]) for row in rows}
    for name in files:
        for number, text in enumerate(Path(name).read_text().splitlines(), 1):
            code = text.split("//")[0].strip()
            if END_OF_LOGIC.search(code):
                break
            if not code or SKIP_START.match(code) or (name, str(number)) in drawn:
                continue
            if (name, code) in drawn_text:
                continue
            mutated, control = mutation(code, number, rules)
            if mutated and mutated != code:
                print(f"{'control' if control else 'data'}\t{name}\t{number}")


def read_table(table):
    if not Path(table).exists():
        return []
    with open(table, newline="") as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def append(table, unit, test):
    rules = operators()
    rows = read_table(table)
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    new_file = not Path(table).exists() or Path(table).stat().st_size == 0
    with open(table, "a", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, lineterminator="\n")
        if new_file:
            writer.writeheader()
        for picked in sys.stdin.read().split("\n"):
            if not picked:
                continue
            _, name, number = picked.split("\t")
            text = Path(name).read_text().splitlines()[int(number) - 1]
            code = text.split("//")[0].strip()
            mutated, _ = mutation(code, int(number), rules)
            row = dict(zip(FIELDS, [f"M{next_id:02d}", unit, name, number, code, mutated, test, ""]))
            writer.writerow(row)
            print(f"draw: {row['id']} {name}:{number}: {code}  ->  {mutated}")
            next_id += 1


def tsv(table, *ids):
    for row in read_table(table):
        if not ids or row["id"] in ids:
            print("\t".join(row[field] for field in FIELDS))


def apply(name, number, old, new):
    if not Path(name).exists():
        print(f"file {name} is gone")
        sys.exit(3)
    lines = Path(name).read_text().split("\n")
    number = int(number)

    # Follow a line that edits above it have moved, to the nearest line of the same text
    codes = [text.split("//")[0].strip() for text in lines]
    found = [index + 1 for index, code in enumerate(codes) if code == old]
    if not found:
        print(f"line {name}:{number} is gone, no line reads '{old}'")
        sys.exit(3)
    line = min(found, key=lambda index: abs(index - number))
    if line != number:
        print(f"moved to line {line}")
    text = lines[line - 1]
    lines[line - 1] = text[: len(text) - len(text.lstrip())] + new
    Path(name).write_text("\n".join(lines))


if __name__ == "__main__":
    command, arguments = sys.argv[1], sys.argv[2:]
    if command == "candidates":
        candidates(arguments[1:], arguments[0])
    elif command == "append":
        append(*arguments)
    elif command == "tsv":
        tsv(*arguments)
    elif command == "apply":
        apply(*arguments)
    else:
        sys.exit(f"unknown command {command}")
