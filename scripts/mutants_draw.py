#!/usr/bin/env python3
# Draw one-line RTL mutants: scripts/mutants_draw.py [--add N | --doc RESULTS | --list]

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile
import textwrap
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
DRAWN = ROOT / "dv" / "mutants" / "mutants_drawn.tsv"
DOC = ROOT / "doc" / "mutants.rst"
SOURCES = ["rtl/periph", "rtl/matrix"]
FIRST_COUNT = 30
UNIT_CAP = 2  # rows per unit and kind before the cap is lifted
COLUMNS = ["id", "draw", "unit", "kind", "file", "line", "operator", "test", "old", "new"]

# UNITS AND THEIR TESTS
UNITS = {
    "omr_cmd_decoder": ("cmd_decoder", "cmd_decoder"),
    "omr_trigger_manager": ("trigger_manager", "trigger_manager"),
    "omr_tag_pool": ("trigger_manager", "trigger_manager"),
    "omr_event_fifo": ("trigger_manager", "trigger_manager"),
    "omr_global_regs": ("global_regs", "global_regs"),
    "omr_cal_sequencer": ("cal_sequencer", "cal_sequencer"),
    "omr_adc_sequencer": ("adc_sequencer", "adc_sequencer"),
    "omr_eoc_fifo": ("merge_tree", "merge_tree"),
    "omr_merge_node": ("merge_tree", "merge_tree"),
    "omr_merge_tree": ("merge_tree", "merge_tree"),
    "omr_event_builder": ("event_builder", "event_builder"),
    "omr_formatter": ("formatter", "formatter"),
    "omr_record_coder": ("formatter", "formatter"),
    "omr_bit_packer": ("formatter", "formatter"),
    "omr_block_fifo": ("formatter", "formatter_fifo"),
    "omr_lanes": ("lanes", "lanes"),
    "omr_lane_tx": ("lanes", "lanes_tx"),
    "omr_loss_sum": ("loss_sum", "loss_sum"),
    "omr_pixel_region": ("pixel_region", "pixel_region"),
    "omr_column_head": ("column", "column"),
    "omr_column_stage": ("column", "column"),
    "omr_core_readout": ("column", "column"),
    "omr_column": ("column", "column_cores"),
    "omr_core": ("core", "core"),
    "omr_core_config": ("core", "core"),
    "omr_matrix": ("matrix", "matrix"),
    "omr_broadcast": ("matrix", "matrix"),
    "omr_hit_or": ("matrix", "matrix"),
    "omr_edge_or": ("matrix", "matrix"),
}

OPERATORS = [
    "eq_ne",          # == and != swapped
    "and_or",         # && and || swapped
    "drop_not",       # a logical ! removed
    "add_sub",        # binary + and - swapped
    "const_step",     # a literal moved by one
    "lt_le",          # < and <=, > and >= swapped
    "invert_if",      # if condition negated
    "bit_index",      # constant bit select moved to its neighbour
    "swap_ternary",   # arms of ?: swapped
    "bit_and_or",     # binary & and | swapped
]

CONTROL_WORDS = set("""
valid ready push pop take accept grant request req ack stall full empty ptr pointer count
counter index level credit state phase pending remaining busy lock locked open close issue
start done wait slot send need run strobe enable en fire hold last first head tail
occupied free sel select kill flush drop addr fill total stored due tick inject expire
""".split())

# OPERATORS
TOKEN = re.compile(
    r"(?P<space>\s+)"
    r"|(?P<sized>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+)"
    r"|(?P<fill>'[01xXzZ])"
    r"|(?P<number>\d[\d_]*)"
    r"|(?P<name>[A-Za-z_$`][A-Za-z0-9_$]*(?:::[A-Za-z_][A-Za-z0-9_]*)*)"
    r"|(?P<string>\"[^\"]*\")"
    r"|(?P<op>\|->|\|=>|<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||->|<<|>>|\+:|-:|\+\+|--|"
    r"\+=|-=|\*\*|::|.)"
)

DECLARATION = re.compile(
    r"^\s*(logic|bit|int|integer|wire|reg|genvar|byte|shortint|longint|localparam|parameter|"
    r"typedef|input|output|inout|import|automatic|[A-Za-z_][A-Za-z0-9_]*_[te])\b"
)
ASSIGNMENT = re.compile(
    r"^(?:[A-Za-z0-9_']+(?:\s*,\s*[A-Za-z0-9_']+)*\s*:(?!:)\s*)?"
    r"(?P<target>[A-Za-z_][A-Za-z0-9_.]*)(?:\[[^\]]*\])*(?:\.[A-Za-z0-9_.]+)?\s*(?:<=|=)(?!=)"
)
CONDITION = re.compile(r"^(?:end\s+)?(?:else\s+)?(?:if\b|(?:unique\s+|priority\s+)?case\b)")
IF_LINE = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\((?P<cond>.*)\)\s*(?:begin)?\s*$")


def tokenize(code):
    tokens = []
    for match in TOKEN.finditer(code):
        kind = match.lastgroup
        tokens.append((kind, match.group(), match.start(), match.end()))
    return tokens


def significant(tokens):
    return [t for t in tokens if t[0] != "space"]


def is_operand_end(token):
    if token is None:
        return False
    kind, text = token[0], token[1]
    if kind in ("name", "number", "sized", "fill"):
        return text not in ("if", "case", "return", "begin", "else")
    return text in (")", "]", "}")


def depth_map(tokens):
    """Round-bracket depth and square-bracket depth before each token."""
    round_depth, square_depth, result = 0, 0, []
    for token in tokens:
        text = token[1]
        if text == ")":
            round_depth -= 1
        if text == "]":
            square_depth -= 1
        result.append((round_depth, square_depth))
        if text == "(":
            round_depth += 1
        if text == "[":
            square_depth += 1
    return result


def cast_widths(tokens):
    """Indices of tokens inside a width cast such as (W + 1)'(x)."""
    inside, stack = set(), []
    for i, token in enumerate(tokens):
        if token[1] == "(":
            stack.append(i)
        elif token[1] == ")" and stack:
            start = stack.pop()
            if i + 1 < len(tokens) and tokens[i + 1][1] == "'":
                inside.update(range(start, i + 1))
    return inside


def literal_step(text):
    match = re.fullmatch(r"(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if not match:
        return None
    width_text, signed, base_char, digits = match.groups()
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[base_char.lower()]
    value = int(digits.replace("_", ""), base)
    width = int(width_text) if width_text else 32
    new_value = value + 1 if value + 1 < (1 << width) else value - 1
    if base == 2:
        new_digits = format(new_value, "b")
    elif base == 8:
        new_digits = format(new_value, "o")
    elif base == 16:
        new_digits = format(new_value, "x")
    else:
        new_digits = str(new_value)
    return f"{width_text}'{signed}{base_char}{new_digits}"


def sites(code, operator):
    """Every (start, end, replacement) edit of one operator on a code line."""
    tokens = significant(tokenize(code))
    depths = depth_map(tokens)
    casts = cast_widths(tokens)
    edits = []
    for i, token in enumerate(tokens):
        kind, text, start, end = token
        if i in casts:
            continue
        previous = tokens[i - 1] if i > 0 else None
        following = tokens[i + 1] if i + 1 < len(tokens) else None
        round_depth, square_depth = depths[i]
        if operator == "eq_ne" and text in ("==", "!="):
            edits.append((start, end, "!=" if text == "==" else "=="))
        elif operator == "and_or" and text in ("&&", "||"):
            edits.append((start, end, "||" if text == "&&" else "&&"))
        elif operator == "drop_not" and text == "!":
            edits.append((start, end, ""))
        elif operator == "add_sub" and text in ("+", "-") and is_operand_end(previous):
            if square_depth > 0:
                continue
            edits.append((start, end, "-" if text == "+" else "+"))
        elif operator == "const_step" and kind == "sized":
            new = literal_step(text)
            if new:
                edits.append((start, end, new))
        elif operator == "const_step" and kind == "number" and square_depth == 0:
            if following is not None and following[1].startswith("'"):
                continue
            value = int(text.replace("_", ""))
            edits.append((start, end, str(value + 1)))
        elif operator == "lt_le" and text in ("<", ">", ">="):
            edits.append((start, end, {"<": "<=", ">": ">=", ">=": ">"}[text]))
        elif operator == "lt_le" and text == "<=" and round_depth > 0:
            edits.append((start, end, "<"))
        elif operator == "bit_index" and kind == "number" and square_depth == 1:
            if previous is not None and previous[1] == "[" and following is not None and following[1] == "]":
                value = int(text.replace("_", ""))
                edits.append((start, end, str(value - 1 if value > 0 else value + 1)))
        elif operator == "bit_and_or" and text in ("&", "|") and is_operand_end(previous):
            edits.append((start, end, "|" if text == "&" else "&"))
    if operator == "invert_if":
        match = IF_LINE.match(code)
        if match and balanced(match.group("cond")):
            cond = match.group("cond")
            edits.append((match.start("cond") - 1, match.end("cond") + 1, f"(!({cond}))"))
    if operator == "swap_ternary":
        for start, end, new in ternary_swap_edits(code, tokens):
            edits.append((start, end, new))
    return edits


def scan_level(tokens, first, stops):
    """First token from `first` on that closes the level or is one of `stops` on it."""
    depth = 0
    for i in range(first, len(tokens)):
        text = tokens[i][1]
        if text in "([{":
            depth += 1
        elif text in ")]}":
            if depth == 0:
                return i, True
            depth -= 1
        elif text in stops and depth == 0:
            return i, False
    return None, False


def ternary_swap_edits(code, tokens):
    marks = [i for i, t in enumerate(tokens) if t[1] == "?"]
    if len(marks) != 1:
        return []
    start = marks[0]
    colon, closed = scan_level(tokens, start + 1, (":",))
    if colon is None or closed:
        return []
    end, _ = scan_level(tokens, colon + 1, (";", ",", "?"))
    if end is None or tokens[end][1] == "?":
        return []
    true_arm = code[tokens[start][3]:tokens[colon][2]].strip()
    false_arm = code[tokens[colon][3]:tokens[end][2]].strip()
    if not true_arm or not false_arm or true_arm == false_arm:
        return []
    return [(tokens[start][2], tokens[end][2], f"? {false_arm} : {true_arm}")]


def balanced(text):
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return False
    return depth == 0


def apply_edit(code, edit):
    start, end, new = edit
    return code[:start] + new + code[end:]


# CANDIDATE LINES
def strip_comment(line, in_block):
    code, i = "", 0
    while i < len(line):
        if in_block:
            close = line.find("*/", i)
            if close < 0:
                return code, True
            i, in_block = close + 2, False
        elif line.startswith("/*", i):
            in_block, i = True, i + 2
        elif line.startswith("//", i):
            break
        else:
            code += line[i]
            i += 1
    return code.rstrip(), in_block


def candidates(path):
    """Logic lines of one unit file: (line number, text, kind, operators)."""
    lines = path.read_text().splitlines()
    result = []
    in_block = False
    in_header = False
    macro_depth = 0
    typedef_depth = 0
    in_declaration = False
    depth = None  # begin/end depth inside an always block or function
    simulation_only = False
    in_function = False
    elaboration = False
    reset_level = None
    in_assign = False
    target = None
    for number, raw in enumerate(lines, start=1):
        code, in_block = strip_comment(raw, in_block)
        stripped = code.strip()
        if not stripped:
            continue
        words = re.findall(r"[A-Za-z_][A-Za-z0-9_]*", stripped)
        opens, closes = words.count("begin"), words.count("end")

        # simulation-only code, module header, macros, typedefs and declarations
        if re.match(r"`ifndef\s+SYNTHESIS\b", stripped):
            simulation_only = True
        if simulation_only:
            simulation_only = not stripped.startswith("`endif")
            continue
        if re.match(r"module\b", stripped):
            in_header = True
        if in_header:
            in_header = not re.search(r"\)\s*;$", stripped)
            continue
        if macro_depth or stripped.startswith("`"):
            macro_depth += stripped.count("(") - stripped.count(")")
            continue
        if typedef_depth or (stripped.startswith("typedef") and "{" in stripped):
            typedef_depth += stripped.count("{") - stripped.count("}")
            continue
        if in_declaration or (DECLARATION.match(code) and not in_assign):
            in_declaration = not stripped.endswith(";")
            continue

        # always blocks and functions
        if re.match(r"function\b", stripped):
            depth, in_function = 0, True
            elaboration = bool(re.match(r"function\s+automatic\s+(int|integer)\b", stripped))
            continue
        if re.match(r"endfunction\b", stripped):
            depth, in_function, elaboration = None, False, False
            continue
        if re.match(r"always(_comb|_ff|_latch)?\b", stripped):
            depth = opens - closes
            continue
        procedural = depth is not None and not elaboration
        if depth is not None:
            level = depth
            depth += opens - closes
            if re.match(r"if\s*\(\s*!\s*rst_n\w*\s*\)", stripped):
                reset_level = level
            elif reset_level is not None and stripped.startswith("end") and level - 1 == reset_level:
                reset_level = None
            if depth <= 0 and not in_function:
                depth = None
        if reset_level is not None or re.search(r"\brst_n\w*", stripped):
            continue

        # continuous assignments
        if re.match(r"assign\b", stripped):
            in_assign = True
            match = re.match(r"assign\s+([A-Za-z_][A-Za-z0-9_.]*)", stripped)
            target = match.group(1) if match else ""
        if not procedural and not in_assign:
            continue
        if re.match(r"for\b", stripped) or stripped.startswith("."):
            in_assign = in_assign and not stripped.endswith(";")
            continue
        if procedural and not in_assign:
            match = ASSIGNMENT.match(stripped)
            if match:
                target = match.group("target")
            elif CONDITION.match(stripped):
                target = None

        operators = [op for op in OPERATORS if sites(code, op)]
        if operators:
            drives_control = target is not None and bool(CONTROL_WORDS & set(re.split(r"[_.]", target)))
            condition = procedural and bool(CONDITION.match(stripped))
            kind = "control" if condition or drives_control else "data"
            result.append((number, raw, kind, operators))
        if in_assign and stripped.endswith(";"):
            in_assign = False
    return result


# RANDOM DRAW
def random_source(seed, size=1 << 16):
    # shuf reads its randomness from this file, so a seed gives the same draw
    # on every machine for the same RTL.
    data, counter = bytearray(), 0
    while len(data) < size:
        data += hashlib.sha256(f"{seed}:{counter}".encode()).digest()
        counter += 1
    handle = tempfile.NamedTemporaryFile(delete=False)
    handle.write(bytes(data))
    handle.close()
    return handle.name


def shuf(items, seed, count=None):
    source = random_source(seed)
    try:
        command = ["shuf", f"--random-source={source}"]
        if count is not None:
            command += ["-n", str(count)]
        output = subprocess.run(command, input="\n".join(items) + "\n", capture_output=True,
                                text=True, check=True).stdout
    finally:
        os.unlink(source)
    return [line for line in output.splitlines() if line]


def read_table():
    if not TABLE.exists():
        return []
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line]


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    lines = ["\t".join(COLUMNS)]
    for row in rows:
        fields = [str(row[column]) for column in COLUMNS]
        if any("\t" in field or "\n" in field for field in fields):
            sys.exit(f"mutants_draw: row {row['id']} has a tab or a line break")
        lines.append("\t".join(fields))
    TABLE.write_text("\n".join(lines) + "\n")


def squeeze(text):
    return re.sub(r"\s+", "", text)


def draw(count, existing):
    draw_number = 1 + max((int(row["draw"]) for row in existing), default=0)
    # Rows follow their line when it moves, so a line is taken by its text as well.
    taken = {(row["file"], int(row["line"])) for row in existing}
    taken_text = {(row["file"], squeeze(row["old"])) for row in existing}
    pool = {}
    for folder in SOURCES:
        for path in sorted((ROOT / folder).glob("*.sv")):
            relative = path.relative_to(ROOT).as_posix()
            for number, raw, kind, operators in candidates(path):
                if (relative, number) in taken or (relative, squeeze(raw.strip())) in taken_text:
                    continue
                pool[f"{relative}:{number}"] = (relative, path.stem, number, raw, kind, operators)

    order = shuf(sorted(pool), f"omr-mutants-draw-{draw_number}")
    quota = {"control": count // 2, "data": count - count // 2}
    picked, per_unit = [], {}
    for cap in (UNIT_CAP, count):
        for key in order:
            relative, stem, number, raw, kind, operators = pool[key]
            unit = UNITS.get(stem, (stem.removeprefix("omr_"),) * 2)[0]
            if key in picked or quota[kind] == 0 or per_unit.get((unit, kind), 0) >= cap:
                continue
            picked.append(key)
            quota[kind] -= 1
            per_unit[(unit, kind)] = per_unit.get((unit, kind), 0) + 1
    if sum(quota.values()):
        sys.exit(f"mutants_draw: too few candidate lines, {quota} still open")

    rows = []
    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    for key in sorted(picked, key=lambda k: (pool[k][0], pool[k][2])):
        relative, stem, number, raw, kind, operators = pool[key]
        unit, test = UNITS.get(stem, (stem.removeprefix("omr_"),) * 2)
        mutant_id = f"M{next_id:02d}"
        operator = shuf(operators, f"omr-mutants-{mutant_id}-operator", 1)[0]
        code, _ = strip_comment(raw, False)
        edits = sites(code, operator)
        labels = [str(i) for i in range(len(edits))]
        edit = edits[int(shuf(labels, f"omr-mutants-{mutant_id}-site", 1)[0])]
        new = apply_edit(code, edit) + raw[len(code):]
        rows.append({
            "id": mutant_id,
            "draw": draw_number,
            "unit": unit,
            "kind": kind,
            "file": relative,
            "line": number,
            "operator": operator,
            "test": test,
            "old": raw.strip(),
            "new": new.strip(),
        })
        next_id += 1
    return rows


# DOCUMENT
INTRODUCTION = """Mutants
=======

Every row of the table below is a deliberate test bug, a one-line fault that the
named test must notice. A mutant is applied only to a copy of ``rtl/`` under
``build/mutants/<id>/``. It is never written into the RTL, and no switch of the
design selects it.

Drawing
-------

We draw the lines with ``scripts/mutants_draw.py``. It collects the logic lines
of the units in ``rtl/periph`` and ``rtl/matrix`` that hold an operator from the
list below, and orders them once with ``shuf`` on a fixed random source, so the
same RTL always gives the same draw. Packages, wrappers, declarations, reset
branches, assertions and simulation-only code are left out.

- Half of a draw is control logic (conditions, handshakes, pointer, counter and
  state updates) and half is data logic.
- No unit gets more than two rows of a kind while other units still have lines.
- The fault of a line is picked, again with ``shuf``, from the operators that
  apply to it.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operator
     - Fault
   * - ``eq_ne``
     - ``==`` and ``!=`` swapped
   * - ``and_or``
     - ``&&`` and ``||`` swapped
   * - ``drop_not``
     - one logical ``!`` removed
   * - ``add_sub``
     - binary ``+`` and ``-`` swapped
   * - ``const_step``
     - a literal moved by one
   * - ``lt_le``
     - ``<`` and ``<=`` swapped, or ``>`` and ``>=``
   * - ``invert_if``
     - an ``if`` condition negated
   * - ``bit_index``
     - a constant bit select moved to its neighbour
   * - ``swap_ternary``
     - the two arms of ``?:`` swapped
   * - ``bit_and_or``
     - binary ``&`` and ``|`` swapped

The table ``dv/mutants/mutants.tsv`` is committed before any run, and
``dv/mutants/mutants_drawn.tsv`` keeps every row as it was drawn, before its
first run. A row leaves the table only if it does not build or its line is
really gone. For each row that leaves, a later draw
(``scripts/mutants_draw.py --add N``) appends one row on a line not drawn
before, so the table keeps 30 standing rows.

Running
-------

``make mutants`` runs every row through ``scripts/mutants_run.sh``, which also
takes a list of IDs. It first runs each named test on the unchanged RTL. A row
whose test is missing, fails there or does not compile the mutated file gets no
verdict. For every other row the line is replaced in the copy and the test is
built against the copy through ``OMR_RTL_ROOT``. A line that has moved since the
draw is followed to the nearest line that still reads as drawn, with all white
space ignored, so reformatting does not retire a row. A mutant may take twice
the wall-clock time of its baseline plus 120 s.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - killed
     - The test fails by a check, an assertion or its cycle watchdog.
   * - survived
     - The test passes.
   * - time-out, crash
     - The test ran out of wall-clock time or stopped without a failing check.
       This is not a kill.
   * - build error, line gone
     - The mutant was not run, and the row must leave the table.
   * - not run
     - The test of the row is missing, fails on the unchanged RTL or does not
       compile the file of the row.

A survivor needs a new directed test that kills it, a proof of equivalence by
eqy or a waiver. Proofs and waivers are listed in ``dv/mutants/waivers.tsv``
with the disposition ``equivalent`` or ``waived`` and a reason. The eqy
configuration of a row is ``formal/equiv/<id>/<id>.eqy``. It is run from the top
of the tree and reads the mutated copy as its gate. At most two rows are waived.
The run fails while a row has no verdict, a row must leave the table, or a
survivor has no proof or waiver.

Results
-------

The result column is written by ``scripts/mutants_run.sh --doc`` from the last
run of each row.

"""


def join_ids(ids):
    return ids[0] if len(ids) == 1 else ", ".join(ids[:-1]) + " and " + ids[-1]


def render(rows, results):
    waivers = {}
    if WAIVERS.exists():
        lines = WAIVERS.read_text().splitlines()
        header = lines[0].split("\t")
        for line in lines[1:]:
            if line:
                row = dict(zip(header, line.split("\t")))
                waivers[row["id"]] = row

    def literal(text):
        return "``" + text.replace("``", "` `") + "``"

    out = INTRODUCTION.splitlines()
    text = []
    drawn = [line.split("\t")[0] for line in DRAWN.read_text().splitlines()[1:] if line] \
        if DRAWN.exists() else []
    standing = {row["id"] for row in rows}
    retired = [mutant_id for mutant_id in drawn if mutant_id not in standing]
    added = [row["id"] for row in rows if int(row["draw"]) > 1]
    if retired:
        text.append(f"{join_ids(retired)} left the table because their lines are gone, and later "
                    f"draws added {join_ids(added)}.")
    verdicts = [results.get(row["id"], "not run").split(" ")[0].rstrip(":,") for row in rows]
    if results:
        counts = ", ".join(f"{verdicts.count(v)} {v}" for v in sorted(set(verdicts)))
        text.append(f"The last run of the {len(rows)} rows through "
                    f"``scripts/mutants_run.sh --doc`` gave {counts}.")
    if text:
        # Spaces inside a literal must not become line breaks.
        joined = re.sub(r"``[^`]*``", lambda m: m.group().replace(" ", "\0"), " ".join(text))
        out += [line.replace("\0", " ") for line in textwrap.wrap(joined, 80)]
        out.append("")
    out.append(".. list-table::")
    out.append("   :header-rows: 1")
    out.append("   :widths: 5 10 7 18 9 31 10 10")
    out.append("")
    for title in ["ID", "Unit", "Kind", "Line", "Operator", "Change", "Test", "Result"]:
        out.append(f"   {'*' if title == 'ID' else ' '} - {title}")
    for row in rows:
        result = results.get(row["id"], "not run")
        waiver = waivers.get(row["id"])
        if waiver and result.startswith("survived"):
            result = f"{waiver['disposition']}: {waiver['reason']}"
        out.append(f"   * - {row['id']}")
        out.append(f"     - {row['unit']}")
        out.append(f"     - {row['kind']}")
        out.append(f"     - ``{Path(row['file']).name}:{row['line']}``")
        out.append(f"     - {row['operator']}")
        out.append(f"     - {literal(row['old'])}")
        out.append("")
        out.append(f"       {literal(row['new'])}")
        out.append(f"     - {row['test']}")
        out.append(f"     - {result}")
    DOC.write_text("\n".join(out) + "\n")


def read_results(path):
    results = {}
    if path and Path(path).exists():
        for line in Path(path).read_text().splitlines():
            fields = line.split("\t") + ["", ""]
            mutant_id, verdict, detail = fields[0], fields[1], fields[2]
            if verdict == "killed":
                results[mutant_id] = f"killed ({detail})"
            elif verdict == "survived":
                results[mutant_id] = f"survived, {detail.split(', ')[-1]}"
            elif verdict:
                results[mutant_id] = f"{verdict}: {detail}" if detail else verdict
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--add", type=int, metavar="N", help="append N rows in a new draw")
    parser.add_argument("--doc", metavar="RESULTS", nargs="?", const="",
                        help="only render doc/mutants.rst, with results from RESULTS")
    parser.add_argument("--list", action="store_true", help="print the candidate lines")
    args = parser.parse_args()

    if args.list:
        for folder in SOURCES:
            for path in sorted((ROOT / folder).glob("*.sv")):
                for number, raw, kind, operators in candidates(path):
                    print(f"{path.relative_to(ROOT)}:{number}\t{kind}\t{','.join(operators)}\t{raw.strip()}")
        return

    existing = read_table()
    if args.doc is not None:
        render(existing, read_results(args.doc))
        return
    if args.add is None and existing:
        sys.exit("mutants_draw: the table exists, later draws only add rows (--add N)")
    count = args.add if args.add is not None else FIRST_COUNT
    rows = existing + draw(count, existing)
    write_table(rows)
    render(rows, {})
    print(f"mutants_draw: {len(rows) - len(existing)} rows added, {len(rows)} in the table")


if __name__ == "__main__":
    main()
