#!/usr/bin/env python3
# run from the repository root on a copy of the tree, never on rtl/ of the repository itself

import argparse
import os
import re
import sys

TABLE = "dv/mutants/mutants.tsv"
MOVE_WINDOW = 40
SELECT = "mutant_select"

# Under SFH_MUTANT_SELECT the select is a constant, because eqy compares a row with its plain copy
# that way and takes only a constant reset value.
SELECT_DECLARATION = """\
  // mutant select
`ifdef SFH_MUTANT_SELECT
  localparam [31:0] mutant_select = `SFH_MUTANT_SELECT;
`else
  reg [31:0] mutant_select;
  initial begin
    if (!$value$plusargs("mutant=%d", mutant_select)) mutant_select = 32'd0;
  end
`endif
"""

# A generate condition must stay constant, so this row keeps both blocks and selects between the
# two readies. Its form is written out here and checked against the text it replaces.
HAND_FORMS = {
    "m31": (
        """\
    if (IS_RECOVERY != 0) begin : g_ready
      wire stall = !first && live_q && (beat_q == hdr_end_beat) && !fits && !hdr_fail;
      assign s_tready = sweep_done && !stall;
    end else begin : g_no_ready
      assign s_tready = 1'b1;
    end
""",
        """\
    if (IS_RECOVERY != 0) begin : g_ready
      wire stall = !first && live_q && (beat_q == hdr_end_beat) && !fits && !hdr_fail;
      assign s_tready = (SELECT_K) ? 1'b1 : (sweep_done && !stall);
    end else begin : g_no_ready
      wire stall = !first && live_q && (beat_q == hdr_end_beat) && !fits && !hdr_fail;
      assign s_tready = (SELECT_K) ? (sweep_done && !stall) : 1'b1;
    end
""",
    ),
}

LVALUE = re.compile(r"^([A-Za-z_][\w\[\]:+\-*' ]*?|\{[\w\[\]:+\-*', ]+\})\s*(<=|=)\s+(.*);$")
CONTINUOUS = re.compile(r"^((?:wire|assign)\b.*?[^=!<>])=\s+(.*);$")
IF_HEADER = re.compile(r"^((?:end\s+)?(?:else\s+)?)if\s*\(")


class NotHandled(Exception):
    pass


def rows(ids):
    table = {}
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            table[fields[0]] = fields
    missing = [i for i in ids if i not in table]
    if missing:
        sys.exit("schema: no table row " + " ".join(missing))
    return [table[i] for i in ids]


def number(row_id):
    return int(re.sub(r"\D", "", row_id))


# same rule as run.sh: the recorded line, the only copy, or the only copy near the recorded line
def locate(lines, old, recorded):
    found = [n for n, text in enumerate(lines, 1) if text.strip() == old]
    if recorded in found:
        return recorded
    if len(found) != 1:
        found = [n for n in found if abs(n - recorded) <= MOVE_WINDOW]
    if len(found) != 1:
        raise NotHandled("line %d no longer holds the old text (copies at %s)" % (recorded, found))
    return found[0]


def closing(text, start):
    depth = 0
    for position in range(start, len(text)):
        if text[position] in "([{":
            depth += 1
        elif text[position] in ")]}":
            depth -= 1
            if depth == 0:
                return position
    return -1


def whole_group(text):
    return text[0] in "({" and closing(text, 0) == len(text) - 1


def indent(text):
    return text[: len(text) - len(text.lstrip())]


def previous_code(lines, index):
    for text in reversed(lines[:index]):
        code = text.split("//")[0].strip()
        if code:
            return code
    return ""


def rewrite(lines, index, old, new, select):
    """Return (first index, last index, replacement lines, form) for the row at lines[index]."""
    pad = indent(lines[index])
    before = previous_code(lines, index)
    header = IF_HEADER.match(old)

    if header:
        if re.search(r"begin\s*:", old):
            raise NotHandled("a labelled if is a generate condition")
        last = index
        while not re.search(r"\bbegin$", lines[last].strip()):
            last += 1
            if last - index > 8 or last >= len(lines):
                raise NotHandled("if header without begin")
        old_text = " ".join(t.strip() for t in lines[index : last + 1])
        new_text = " ".join([new] + [t.strip() for t in lines[index + 1 : last + 1]])
        new_header = IF_HEADER.match(new_text)
        if not new_header or new_header.group(1) != header.group(1):
            raise NotHandled("the new text changes the if header itself")
        old_end = closing(old_text, header.end() - 1)
        new_end = closing(new_text, new_header.end() - 1)
        if old_text[old_end:] != new_text[new_end:]:
            raise NotHandled("the new text changes the tail of the if header")
        condition_old = old_text[header.end() : old_end]
        condition_new = new_text[new_header.end() : new_end]
        text = "%s%sif ((%s) ? (%s) : (%s))%s" % (
            pad, header.group(1), select, condition_new, condition_old, old_text[old_end + 1 :])
        return index, last, [text], "if condition"

    continuous_old = CONTINUOUS.match(old)
    continuous_new = CONTINUOUS.match(new)
    if continuous_old and continuous_new:
        if continuous_old.group(1) != continuous_new.group(1):
            raise NotHandled("the new text changes the declaration")
        text = "%s%s= (%s) ? (%s) : (%s);" % (
            pad, continuous_old.group(1), select, continuous_new.group(2), continuous_old.group(2))
        return index, index, [text], "continuous assignment"

    statement_old = LVALUE.match(old)
    statement_new = LVALUE.match(new)
    starts_statement = before.endswith((";", "begin", "end", "else")) or before.startswith("case")
    if statement_old and statement_new and starts_statement and not old.startswith(("wire", "reg")):
        text = "%sif (%s) %s\n%selse %s" % (pad, select, new, pad, old)
        return index, index, [text], "procedural statement"

    # the last operand of an expression that began on an earlier line
    if (old.endswith(";") and new.endswith(";") and not before.endswith((";", "begin", "end"))
            and whole_group(old[:-1].rstrip()) and whole_group(new[:-1].rstrip())):
        text = "%s((%s) ? %s : %s);" % (pad, select, new[:-1].rstrip(), old[:-1].rstrip())
        return index, index, [text], "last operand"

    raise NotHandled("no schema form for this line")


def apply_hand_form(lines, row_id, index, select):
    old_block, new_block = HAND_FORMS[row_id]
    old_lines = old_block.splitlines()
    if [t.rstrip() for t in lines[index : index + len(old_lines)]] != old_lines:
        raise NotHandled("the text around the line differs from its hand form")
    return index, index + len(old_lines) - 1, new_block.replace("SELECT_K", select).splitlines(), "hand form"


def declare_select(lines):
    module = next((n for n, t in enumerate(lines) if t.startswith("module ")), None)
    if module is None:
        raise NotHandled("no module line")
    end = next((n for n in range(module, len(lines)) if lines[n].startswith(");")), None)
    if end is None:
        raise NotHandled("no end of the port list")
    return lines[: end + 1] + [""] + SELECT_DECLARATION.splitlines() + lines[end + 1 :]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tree", required=True, help="copy of the repository to rewrite")
    parser.add_argument("--plain", action="store_true", help="apply the one row as it stands")
    parser.add_argument("--done", help="file that receives the ids of the rows in the schema")
    parser.add_argument("ids", nargs="+")
    arguments = parser.parse_args()
    if os.path.realpath(arguments.tree) == os.path.realpath("."):
        sys.exit("schema: the tree must be a copy")
    if arguments.plain and len(arguments.ids) != 1:
        sys.exit("schema: --plain takes one row")

    # rows are grouped by file and rewritten from the bottom up, so recorded lines stay put
    by_file = {}
    for row in rows(arguments.ids):
        by_file.setdefault(row[3], []).append(row)

    done = []
    failed = 0
    for name, file_rows in sorted(by_file.items()):
        path = os.path.join(arguments.tree, name)
        with open(path) as handle:
            lines = handle.read().splitlines()
        placed = []
        for row in file_rows:
            row_id, old, new = row[0], row[6], row[7]
            try:
                placed.append((locate(lines, old, int(row[4])) - 1, row))
            except NotHandled as reason:
                print("%s NOT-HANDLED %s: %s" % (row_id, name, reason), file=sys.stderr)
                failed += 1
        placed.sort(key=lambda item: item[0], reverse=True)

        touched = set()
        changed = False
        for index, row in placed:
            row_id, old, new = row[0], row[6], row[7]
            try:
                if arguments.plain:
                    first, last, text, form = index, index, [indent(lines[index]) + new], "plain"
                elif row_id in HAND_FORMS:
                    first, last, text, form = apply_hand_form(lines, row_id, index, "%s == 32'd%d" % (SELECT, number(row_id)))
                else:
                    first, last, text, form = rewrite(lines, index, old, new, "%s == 32'd%d" % (SELECT, number(row_id)))
                if touched & set(range(first, last + 1)):
                    raise NotHandled("another row rewrites the same lines")
            except NotHandled as reason:
                print("%s NOT-HANDLED %s:%d: %s" % (row_id, name, index + 1, reason), file=sys.stderr)
                failed += 1
                continue
            touched |= set(range(first, last + 1))
            lines[first : last + 1] = "\n".join(text).splitlines()
            changed = True
            done.append(row_id)
            print("%s %s %s:%d" % (row_id, form, name, index + 1))

        if changed and not arguments.plain:
            try:
                lines = declare_select(lines)
            except NotHandled as reason:
                sys.exit("schema: %s: %s" % (name, reason))
        with open(path, "w") as handle:
            handle.write("\n".join(lines) + "\n")

    if arguments.done:
        with open(arguments.done, "w") as handle:
            handle.write("".join(i + "\n" for i in arguments.ids if i in done))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
