#!/usr/bin/env python3
# run from the repository root: the first draw writes the table once, and --add N only appends rows

import argparse
import os
import re
import subprocess
import sys

UNITS = ["ing", "arb", "msx", "sym", "spc", "fv", "out"]
TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "note"]
HEADER = (
    "# deliberate test bugs: each row is a one-line fault that dv/mutants/run.sh applies to a copy "
    "of the tree under build/mutants, never to rtl/"
)
SEED_NAME = "scheelite-mutants"

SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|localparam|parameter|genvar|integer|function|"
    r"endfunction|task|endtask|generate|endgenerate|always|initial|for|begin|end|else|default|"
    r"case|casez|endcase)\b|^[`.)#$]"
)
DECLARATION = re.compile(r"^(wire|reg)\b")
NONBLOCKING = re.compile(r"^[A-Za-z_{][\w\[\]{}:,+\-* ']*?\s<=\s")
CONTROL_NAME = re.compile(
    r"(state|valid|vld|ready|rdy|_en\b|_en_|enable|_we\b|_re\b|wen|ren\b|sel|busy|full|empty|"
    r"stall|hold|req|ack|start|done|pend|hit|match|flush|rollback|pop|push|fire|take|accept|"
    r"open|lost|stale|grant|kill|drop|allow|scan|walk|last|first_q|err|ok\b|go\b|flip|commit)"
)

# operators, in this fixed order; each gives a list of (start, end, replacement) on the code part
EQ = re.compile(r"(?<![=!<>])(==|!=)(?!=)")
LOGIC = re.compile(r"(&&|\|\|)")
REL = re.compile(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])")
BOOL_OPERAND = re.compile(
    r"(?:(?<=\()|(?<=&& )|(?<=\|\| )|(?<=[^=!<>]= ))(!?)([A-Za-z_]\w*(?:\[[^\]]*\])?)(?=\s*(?:&&|\|\||\)|\?))"
)
CONST = re.compile(r"1'b([01])")
INC = re.compile(r"([+-]) (?:1\b(?!')|1'b1|(\d+)'d1\b)")
ARITH = re.compile(r"(?<=\w|\)|\]) ([+-]) (?=[\w({~])")
BITWISE = re.compile(r"(?<=\w|\)|\]) ([&|]) (?=[\w({~])")
TILDE = re.compile(r"~(?=[\w({])")
INDEX = re.compile(r"\[(\d+)(?::(\d+))?\]|\[(\d+)\+:")


def flip(text):
    return {"==": "!=", "!=": "==", "&&": "||", "||": "&&", "<": "<=", "<=": "<", ">": ">=", ">=": ">",
            "+": "-", "-": "+", "&": "|", "|": "&"}[text]


def op_eq(code, lo):
    return [(m.start(1), m.end(1), flip(m.group(1))) for m in EQ.finditer(code) if m.start() >= lo]


def op_logic(code, lo):
    return [(m.start(1), m.end(1), flip(m.group(1))) for m in LOGIC.finditer(code) if m.start() >= lo]


def op_rel(code, lo):
    out = []
    for m in REL.finditer(code):
        if m.start() < lo:
            continue
        # skip part-select and shift neighbours such as +: or <<
        if code[m.start(1) - 1:m.start(1)] in "<>" and m.start(1) > 0:
            continue
        out.append((m.start(1), m.end(1), flip(m.group(1))))
    return out


def op_not(code, lo):
    out = []
    for m in BOOL_OPERAND.finditer(code):
        if m.start() < lo:
            continue
        if m.group(1):
            out.append((m.start(1), m.end(1), ""))
        else:
            out.append((m.start(2), m.start(2), "!"))
    return out


def op_const(code, lo):
    return [(m.start(1), m.end(1), "1" if m.group(1) == "0" else "0") for m in CONST.finditer(code)
            if m.start() >= lo]


def op_inc(code, lo):
    out = []
    for m in INC.finditer(code):
        if m.start() < lo:
            continue
        if m.group(0).endswith("1'b1"):
            new = "2'd2"
        elif m.group(2):
            new = "%d'd2" % max(2, int(m.group(2)))
        else:
            new = "2"
        out.append((m.start(), m.end(), "%s %s" % (m.group(1), new)))
    return out


def op_arith(code, lo):
    return [(m.start(1), m.end(1), flip(m.group(1))) for m in ARITH.finditer(code) if m.start() >= lo]


def op_bitwise(code, lo):
    return [(m.start(1), m.end(1), flip(m.group(1))) for m in BITWISE.finditer(code) if m.start() >= lo]


def op_tilde(code, lo):
    return [(m.start(), m.end(), "") for m in TILDE.finditer(code) if m.start() >= lo]


def op_index(code, lo):
    out = []
    for m in INDEX.finditer(code):
        if m.start() < lo:
            continue
        if m.group(3) is not None:
            base = int(m.group(3))
            new = base - 1 if base > 0 else base + 1
            out.append((m.start(3), m.end(3), str(new)))
        elif m.group(2) is None:
            bit = int(m.group(1))
            new = bit - 1 if bit > 0 else bit + 1
            out.append((m.start(1), m.end(1), str(new)))
        else:
            high, low = int(m.group(1)), int(m.group(2))
            step = -1 if low > 0 else 1
            out.append((m.start(1), m.end(2), "%d:%d" % (high + step, low + step)))
    return out


CONTROL_OPS = [("eq-swap", op_eq), ("logic-swap", op_logic), ("compare-swap", op_rel),
               ("invert-operand", op_not), ("const-flip", op_const)]
DATAPATH_OPS = [("const-flip", op_const), ("inc-by-two", op_inc), ("add-sub-swap", op_arith),
                ("and-or-swap", op_bitwise), ("drop-not", op_tilde), ("index-off-by-one", op_index)]


def constant_spans(code):
    """Mark the characters inside bit ranges and replication counts, which are widths, not logic."""
    mask = [False] * len(code)
    depth = 0
    for position, char in enumerate(code):
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        elif depth > 0:
            mask[position] = True
    for m in re.finditer(r"\{\s*(\([^{}]*\)|[\w']+)\s*\{", code):
        for position in range(m.start(1), m.end(1)):
            mask[position] = True
    return mask


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def classify(code):
    """Return (class, first column the faults may touch) or None for a skipped line."""
    stripped = code.strip()
    if not stripped or stripped.startswith("/*") or stripped.startswith("*"):
        return None
    lead = len(code) - len(code.lstrip())
    if "rst_n" in stripped:
        return None
    if re.match(r"^(end else if|else if|if)\s*\(", stripped):
        return "control", lead
    if SKIP_START.match(stripped):
        return None
    if DECLARATION.match(stripped) and "=" not in stripped:
        return None
    if stripped.endswith(":") or re.match(r"^[\w']+\s*:", stripped):
        return None
    lhs = ""
    lo = lead
    m = NONBLOCKING.match(stripped)
    if m:
        lhs = stripped[:m.end()]
        lo = lead + m.end()
    else:
        m = re.match(r"^(assign\s+|wire\s+(\[[^\]]*\]\s*)?|reg\s+(\[[^\]]*\]\s*)?)?([\w\[\]{}:, ]+?)\s=\s", stripped)
        if m:
            lhs = m.group(4)
            lo = lead + m.end()
    rhs = code[lo:]
    if (CONTROL_NAME.search(lhs) or re.match(r"^\s*1'b[01];$", rhs) or EQ.search(rhs) or LOGIC.search(rhs) or "?" in rhs
            or REL.search(rhs)):
        return "control", lo
    return "datapath", lo


def candidates():
    pools = {"control": [], "datapath": []}
    for unit in UNITS:
        with open("rtl/%s/%s.f" % (unit, unit)) as listing:
            files = [name.strip() for name in listing if name.strip()]
        for path in files:
            with open(path) as source:
                lines = source.read().split("\n")
            if lines and "generated by" in lines[0]:
                continue
            in_block = False
            for number, text in enumerate(lines, start=1):
                if in_block:
                    if "*/" in text:
                        in_block = False
                    continue
                if text.strip().startswith("/*"):
                    in_block = "*/" not in text
                    continue
                code = code_part(text)
                kind = classify(code)
                if kind is None:
                    continue
                line_class, lo = kind
                ops = CONTROL_OPS if line_class == "control" else DATAPATH_OPS
                faults = []
                mask = constant_spans(code)
                for name, op in ops:
                    for start, end, new in op(code, lo):
                        if name != "index-off-by-one" and any(mask[start:max(end, start + 1)]):
                            continue
                        faults.append((name, code[:start] + new + code[end:]))
                if faults:
                    pools[line_class].append((unit, path, number, text, faults))
    return pools


def shuf(items, count, source_name):
    """Pick count items with shuf and a fixed random source made by yes."""
    data = "".join("%d\n" % index for index in range(len(items)))
    result = subprocess.run(
        ["bash", "-c", 'shuf -n %d --random-source=<(yes "%s")' % (count, source_name)],
        input=data, capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30, help="rows of the first draw, half per class")
    parser.add_argument("--add", type=int, default=0, help="append this many rows to an existing table")
    parser.add_argument("--class", dest="line_class", choices=["control", "datapath"],
                        help="with --add, draw every new row from this class")
    parser.add_argument("--list", action="store_true", help="print the lines to draw from and stop")
    args = parser.parse_args()

    if args.list:
        for line_class, pool in candidates().items():
            for unit, path, number, text, faults in pool:
                print("%s\t%s:%d\t%s\t%s" % (line_class, path, number, text.strip(),
                                              ",".join(sorted({name for name, _ in faults}))))
        return

    existing = []
    if os.path.exists(TABLE):
        if not args.add:
            sys.exit("draw.py: %s exists, the first draw is done once (use --add N)" % TABLE)
        with open(TABLE) as table:
            existing = [row.rstrip("\n").split("\t") for row in table
                        if row.strip() and not row.startswith("#") and not row.startswith("id\t")]
    elif args.add:
        sys.exit("draw.py: --add needs an existing %s" % TABLE)

    total = args.add if args.add else args.count
    draw_number = 1
    if existing:
        with open(TABLE) as table:
            draw_number += sum(1 for row in table if row.startswith("# draw "))
    taken = {(row[3], row[4]) for row in existing}
    pools = candidates()
    rows = []
    # ids of rows that left the table are not used again
    next_id = max([int(row[0][1:]) for row in existing] + [0]) + 1
    shares = (("control", (total + 1) // 2), ("datapath", total // 2))
    if args.add and args.line_class:
        shares = ((args.line_class, total),)
    for line_class, count in shares:
        if count == 0:
            continue
        pool = [entry for entry in pools[line_class] if (entry[1], str(entry[2])) not in taken]
        source = "%s-%d-%s" % (SEED_NAME, draw_number, line_class)
        for unit, path, number, text, faults in shuf(pool, count, source):
            name, new_code = shuf(faults, 1, "%s-%d-%s-%d" % (SEED_NAME, draw_number, path, number))[0]
            comment = text[len(code_part(text)):]
            rows.append([unit, line_class, path, str(number), name, text.strip(),
                         (new_code + comment).strip(), "-", ""])

    rows.sort(key=lambda row: (row[1] != "control", UNITS.index(row[0]), row[2], int(row[3])))
    mode = "a" if existing else "w"
    with open(TABLE, mode) as table:
        if not existing:
            table.write(HEADER + "\n")
            table.write("# drawn by dv/mutants/draw.py, the test and note columns are filled in by hand\n")
            table.write("\t".join(COLUMNS) + "\n")
        table.write("# draw %d: %d rows\n" % (draw_number, len(rows)))
        for row in rows:
            table.write("\t".join(["m%02d" % next_id] + row) + "\n")
            next_id += 1
    print("%d rows written to %s" % (len(rows), TABLE))
    for line_class in ("control", "datapath"):
        print("%s lines to draw from: %d" % (line_class, len(pools[line_class])))


if __name__ == "__main__":
    main()
