#!/usr/bin/env python3
# Draw one-line RTL mutants

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

LBIST_UNITS = [
    "rlb_regfile",
    "rlb_session_ctrl",
    "rlb_pattern_gen",
    "rlb_chain_if",
    "rlb_capture_seq",
    "rlb_compactor",
    "rlb_misr",
]

# Targets that carry values rather than decide when something happens. Every
# other assignment, and every condition, counts as control logic.
LBIST_DATA_TARGETS = {
    "rlb_regfile": {
        "w", "u", "staging", "staging_next", "cfg.cfg", "seed_table", "seed_view", "seed_pick",
        "cfg.seed_data", "read_data", "rdata_q", "byte_mask", "write_bits", "sig_hi_q",
        "signature_view", "status_word", "addr_q", "wdata_q", "strb_q", "irq_enable",
    },
    "rlb_session_ctrl": set(),
    "rlb_pattern_gen": {
        "feedback", "group_and", "group_or", "ring", "seed_word", "prpg_state", "prpg_stepped",
        "prpg_seed", "poly_choice", "data_bit", "weight_bit", "weighted", "ps_data",
        "scan.ps_data", "hold_select", "hold", "scan.hold", "return",
    },
    "rlb_chain_if": {"chain_si", "so_capture", "scan.so_data", "shift_length", "shift_div"},
    "rlb_capture_seq": set(),
    "rlb_compactor": {"channel_bits", "comp_data_q", "partial_q", "chan_out", "comp.data"},
    "rlb_misr": {
        "poly_masks", "feedback", "fold", "misr_next", "misr_q", "match_q", "sig.signature",
        "sig.match",
    },
}

# Rows per unit in the first draw as (control, data), 15 of each. Units without data
# lines take control lines only.
LBIST_QUOTA = {
    "rlb_regfile": (2, 3),
    "rlb_session_ctrl": (5, 0),
    "rlb_pattern_gen": (1, 3),
    "rlb_chain_if": (1, 3),
    "rlb_capture_seq": (4, 0),
    "rlb_compactor": (1, 3),
    "rlb_misr": (1, 3),
}

# Fixed operator list. Each drawn line takes one of the operators that change it, in
# rotation by its position in the draw, and is stuck at 0 or 1 only where no other
# operator applies.
OPERATORS = [
    "invert-condition",
    "swap-and-or",
    "change-comparison",
    "off-by-one",
    "drop-term",
    "swap-ternary",
    "reset-value",
    "stick-0",
    "stick-1",
]

# Default test per unit, replaced by hand with the fastest test that should kill the row
LBIST_DEFAULT_TEST = {
    "rlb_regfile": ("top_small", "registers", "1"),
    "rlb_session_ctrl": ("top_small", "lbist_random", "1"),
    "rlb_pattern_gen": ("unit_pattern_small", "pg_random", "1"),
    "rlb_chain_if": ("top_small", "lbist_random", "1"),
    "rlb_capture_seq": ("unit_capture_d8", "cap_random", "1"),
    "rlb_compactor": ("top_small", "lbist_random", "1"),
    "rlb_misr": ("top_small", "lbist_random", "1"),
}

# SRAM BIST units, their data targets, first-draw quotas and default tests
MBIST_UNITS = [
    "rlb_mbist_regfile",
    "rlb_mbist_ctrl",
    "rlb_mbist_seq",
    "rlb_mbist_port",
    "rlb_mbist_bira",
    "rlb_mbist_fail_log",
]

MBIST_DATA_TARGETS = {
    "rlb_mbist_regfile": {
        "read_data", "w", "word", "log_head0_word", "log_head1_word", "session_view",
        "mem_status_word", "background_view", "fail_count", "repair", "staging", "algorithm",
        "rdata_q", "wdata_q", "addr_q", "strb_q", "mask", "irq_enable",
    },
    "rlb_mbist_ctrl": {
        "causes", "causes_q", "cfg_error_q", "plan_words", "max_words_q", "mem_result_q",
        "commit_value", "plan_round", "round_q",
    },
    "rlb_mbist_seq": {
        "op_write_next", "op_invert_next", "op_down_next", "op_index_next", "bg_index_next",
        "element_index_next", "op_write", "op_invert", "op_down",
    },
    "rlb_mbist_port": {
        "wdata_q", "address_q", "word", "expected", "difference", "failing", "fail_mask_q",
        "fail_row_q", "fail_column_q", "fail_tag_q", "info_q", "flip", "pass_repair", "repair_q",
        "repair_row_addr", "repair_io_index", "io_bits", "mem",
    },
    "rlb_mbist_bira": {
        "solution_q", "solution_next", "alloc_row", "alloc_io", "rows", "ios", "event_row",
        "event_mask", "io_mask", "bits", "first_io", "second_io", "node", "row_rank", "io_rank",
        "best", "mem",
    },
    "rlb_mbist_fail_log": {"incoming", "head_q", "dropped_q", "log"},
}

MBIST_QUOTA = {
    "rlb_mbist_regfile": (2, 3),
    "rlb_mbist_ctrl": (5, 1),
    "rlb_mbist_seq": (3, 1),
    "rlb_mbist_port": (2, 4),
    "rlb_mbist_bira": (2, 4),
    "rlb_mbist_fail_log": (1, 2),
}

MBIST_DEFAULT_TEST = {
    "rlb_mbist_regfile": ("top_mbist_small", "registers", "1"),
    "rlb_mbist_ctrl": ("top_mbist_small", "random", "1"),
    "rlb_mbist_seq": ("top_mbist_small", "random", "1"),
    "rlb_mbist_port": ("top_mbist_small", "random", "1"),
    "rlb_mbist_bira": ("unit_bira_r2i2_w64", "bira_exact", "1"),
    "rlb_mbist_fail_log": ("top_mbist_small", "gonogo_faults", "1"),
}

# Streaming-scan units, their data targets, first-draw quotas and default tests. The
# host wrapper only connects the node to the scan unit, so it has no lines to draw.
SSN_UNITS = [
    "rlb_ssn_regfile",
    "rlb_ssn_ctrl",
    "rlb_ssn_node",
    "rlb_ssn_scan",
    "rlb_ssn_hop",
]

SSN_DATA_TARGETS = {
    "rlb_ssn_regfile": {
        "w", "read_data", "rdata_q", "prdata", "addr_q", "wdata_q", "strb_q", "byte_mask",
        "write_bits", "staging", "staging_next", "cfg.session", "host_staging",
        "host_staging_next", "cfg.host", "capture_view", "host_cfg_view", "host_offset_view",
        "host_build_view", "host_status_view", "irq_enable",
    },
    "rlb_ssn_ctrl": {
        "slice_length", "slice_end", "session_causes", "window", "low_q", "high_q", "product_q",
        "window_bits_q", "queue_low_q", "queue_high_q", "causes_q", "cfg_error_q", "progress_q",
        "stat.cfg_error", "stat.progress",
    },
    "rlb_ssn_node": {
        "host", "session_d.slice_bits", "session_d.out_bits", "session_d.wrap_limit",
        "session_d.wrap_step", "session_d.slice_mask", "session_d.first.pos",
        "session_d.first.a_first", "session_d.first.a_limit", "session_d.first.b_limit",
        "session_d.first.a_base", "session_d.first.b_base", "offset", "position_next",
        "runs_d.a_mask", "runs_d.b_mask", "runs_d.a_shift", "runs_d.b_shift", "runs_d.a_limit",
        "runs_d.b_limit", "runs_d.a_base", "runs_d.b_base", "funnel_a", "funnel_b",
        "slice_value", "buffer_value", "buffer_q", "slice_q", "scan.slice", "data_q", "base_a_q",
        "base_b_q", "limit_a_q", "limit_b_q", "end_a_q", "end_b_q", "mask_a", "mask_b",
        "mask_a_q", "mask_b_q", "shift_a_q", "shift_b_q", "sample_bits", "sample_bits_prev",
        "source_a", "source_b", "placed_a", "placed_b", "out_data_q", "bus_out.data",
    },
    "rlb_ssn_scan": {
        "in_bits", "out_bits", "in_lane_mask_q", "out_lane_mask_q", "mask_offset_q",
        "expected_bits", "mask_bits", "chan_in_q", "sample_shift_q", "sample_pattern_q",
        "sample_q", "out_bits_q", "out_bits_prev_q", "expected_q", "mask_q", "compare_shift_q",
        "compare_pattern_q", "failing_lanes", "fail_count_q", "first_pattern_q", "first_shift_q",
        "first_mask_q", "chan_in", "scan.out_bits", "scan.out_bits_prev", "result.result",
    },
    "rlb_ssn_hop": {"data_q", "bus_out.data"},
}

# Shares follow each unit's count of candidate lines, 8, 8, 9, 4 and 1 of the 30
SSN_QUOTA = {
    "rlb_ssn_regfile": (3, 5),
    "rlb_ssn_ctrl": (5, 3),
    "rlb_ssn_node": (4, 5),
    "rlb_ssn_scan": (2, 2),
    "rlb_ssn_hop": (1, 0),
}

SSN_DEFAULT_TEST = {
    "rlb_ssn_regfile": ("top_ssn_small", "registers", "1"),
    "rlb_ssn_ctrl": ("top_ssn_small", "random", "1"),
    "rlb_ssn_node": ("unit_ssn_node_bw13", "node_stream", "1"),
    "rlb_ssn_scan": ("top_ssn_small", "random", "1"),
    "rlb_ssn_hop": ("top_ssn_small", "random", "1"),
}

# Each block draws from its own folder into its own table
BLOCKS = {
    "lbist": {
        "units": LBIST_UNITS, "data": LBIST_DATA_TARGETS, "quota": LBIST_QUOTA,
        "tests": LBIST_DEFAULT_TEST, "rtl": "rtl", "table": "dv/tests/cases/mutants.tsv",
        "prefix": "m", "results": "build/mutants/results.tsv",
    },
    "mbist": {
        "units": MBIST_UNITS, "data": MBIST_DATA_TARGETS, "quota": MBIST_QUOTA,
        "tests": MBIST_DEFAULT_TEST, "rtl": "rtl/mbist", "table": "dv/tests/cases/mbist_mutants.tsv",
        "prefix": "b", "results": "build/mbist_mutants/results.tsv",
    },
    "ssn": {
        "units": SSN_UNITS, "data": SSN_DATA_TARGETS, "quota": SSN_QUOTA,
        "tests": SSN_DEFAULT_TEST, "rtl": "rtl/ssn", "table": "dv/tests/cases/ssn_mutants.tsv",
        "prefix": "s", "results": "build/ssn_mutants/results.tsv",
    },
}
UNITS = LBIST_UNITS
DATA_TARGETS = LBIST_DATA_TARGETS
QUOTA = LBIST_QUOTA
DEFAULT_TEST = LBIST_DEFAULT_TEST

COLUMNS = ["id", "unit", "class", "operator", "old_text", "new_text", "testbench", "test",
           "seed", "status", "reason"]

SKIP_WORDS = ("module", "endmodule", "parameter", "localparam", "typedef", "logic", "input",
              "output", "inout", "import", "function", "endfunction", "task", "endtask",
              "for", "genvar", "begin", "end", "endcase", "else", "always_ff", "always_comb",
              "initial", "case", "unique", "default: ;", "$error", "$fatal", "`")
LVALUE = r"(?:\{[^}]*\}|[A-Za-z_][\w.]*(?:\[[^\]]*\])*(?:\.[\w]+)*)"
ASSIGN_RE = re.compile(r"^(?P<label>(?:[A-Z_][\w]*|default)(?:\s*,\s*[A-Z_][\w]*)*\s*:\s*)?"
                       r"(?P<assign>assign\s+)?(?P<target>" + LVALUE + r")\s*"
                       r"(?P<op><=|\|=|=)\s*(?P<rhs>.*)$")
IF_RE = re.compile(r"^(?:end\s+)?(?:else\s+)?if\s*\(")
RETURN_RE = re.compile(r"^return\s+(?P<rhs>.*)$")


def match_close(text, start):
    """Index of the bracket closing the one at start, or -1."""
    pairs = {"(": ")", "[": "]", "{": "}"}
    stack = []
    for i in range(start, len(text)):
        ch = text[i]
        if ch in pairs:
            stack.append(pairs[ch])
        elif ch in ")]}":
            if not stack or stack[-1] != ch:
                return -1
            stack.pop()
            if not stack:
                return i
    return -1


def depth_map(text):
    """Bracket depth before each character, and the set of indices inside []."""
    depth = []
    inside_index = set()
    level = 0
    square = 0
    for i, ch in enumerate(text):
        if ch in "([{":
            depth.append(level)
            level += 1
            if ch == "[":
                square += 1
            continue
        if ch in ")]}":
            level -= 1
            if ch == "]":
                square -= 1
        depth.append(level)
        if square > 0:
            inside_index.add(i)
    return depth, inside_index


def base_name(target):
    """Target without its indices, for the control or data class."""
    return re.sub(r"\[[^\]]*\]", "", target)


class Line:
    def __init__(self, unit, number, text, kind, target, region_start, in_reset, enums):
        self.unit = unit
        self.number = number
        self.text = text
        self.kind = kind
        self.target = target
        self.region_start = region_start
        self.in_reset = in_reset
        self.enums = enums

    @property
    def region(self):
        return self.text[self.region_start:self.region_end]

    @property
    def region_end(self):
        """A condition ends at its closing parenthesis, so a statement after it is left out."""
        if self.kind == "if":
            close = match_close(self.text, self.region_start - 1)
            if close >= 0:
                return close
        return len(self.text)

    def klass(self):
        if self.kind in ("if", "if-cont"):
            return "control"
        name = base_name(self.target)
        data = DATA_TARGETS[self.unit]
        if name in data or name.split(".")[0] in data:
            return "data"
        return "control"


def parse_enums(text):
    """Enum types and members declared in a file, plus those of the package."""
    types = {"mode_e", "weight_e", "weight_t", "kind_e"}
    members = set()
    for body, name in re.findall(r"typedef\s+enum[^{]*\{([^}]*)\}\s*(\w+)\s*;", text, re.S):
        types.add(name)
        members.update(re.findall(r"\b([A-Z][A-Z0-9_]+)\b", body))
    variables = set()
    unpacked = set()
    for line in text.splitlines():
        m = re.match(r"^\s*([\w:]+)\s+(\w+)\s*(?:\[[^\]]*\])?\s*;", line)
        if m and (m.group(1).split("::")[-1] in types):
            variables.add(m.group(2))
        m = re.match(r"^\s*[\w:]+(?:\s*\[[^\]]*\])*\s+(\w+)\s*\[[^\]]*\]\s*;", line)
        if m:
            unpacked.add(m.group(1))
    return members, variables, unpacked


def scan_file(unit, path):
    """Classify every line of a unit and return the candidate logic lines."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    enums = parse_enums("\n".join(lines))
    result = []
    pending = None
    balance = 0
    reset_indent = None
    for number, raw in enumerate(lines, start=1):
        text = raw.strip()
        indent = len(raw) - len(raw.lstrip())

        # Track the reset branch by indentation
        if reset_indent is not None and text and indent <= reset_indent:
            reset_indent = None
        in_reset = reset_indent is not None and bool(text)
        if re.match(r"^(?:end\s+else\s+)?if\s*\(!rst_n", text) and text.endswith("begin"):
            reset_indent = indent

        # Follow a statement over its continuation lines
        if pending is not None:
            kind, target = pending
            code = text
            balance += sum(code.count(c) for c in "([{") - sum(code.count(c) for c in ")]}")
            if balance <= 0 and (code.endswith(";") or code.endswith("begin") or
                                 code.endswith(")")):
                pending = None
            if kind is not None and "//" not in text and text:
                result.append(Line(unit, number, text, kind + "-cont", target, 0, in_reset,
                                   enums))
            continue

        if not text or text.startswith(("//", "/*", "*", "(*")) or "//" in text:
            continue
        opens = sum(text.count(c) for c in "([{") - sum(text.count(c) for c in ")]}")
        complete = opens <= 0 and (text.endswith(";") or text.endswith("begin") or
                                   text.endswith(")") or text.endswith("end"))

        kind = None
        target = ""
        region = 0
        if IF_RE.match(text):
            if ": g_" in text or "begin :" in text:
                kind = None
            else:
                kind = "if"
                region = text.index("(") + 1
        elif text.startswith(SKIP_WORDS) or re.match(r"^[\w:]+(?:\s*\[[^\]]*\])*\s+\w+\s*[;,\[]",
                                                       text):
            kind = None
        elif RETURN_RE.match(text):
            kind = "assign"
            target = "return"
            region = len("return ")
        else:
            m = ASSIGN_RE.match(text)
            if m and not m.group("target").startswith("unused"):
                kind = "assign"
                target = m.group("target")
                region = m.start("rhs")
        if kind is not None:
            result.append(Line(unit, number, text, kind, target, region, in_reset, enums))
        if not complete:
            pending = (kind, target)
            balance = opens
    return result


def binary_ops(region, ops):
    """Positions of binary operators (spaced on both sides) outside of [] indices."""
    _, inside = depth_map(region)
    found = []
    pattern = re.compile(r"(?<= )(" + "|".join(re.escape(o) for o in ops) + r")(?= )")
    for m in pattern.finditer(region):
        if m.start() not in inside:
            found.append((m.start(), m.group(1)))
    return found


def operand_end(region, start):
    """End of the operand that begins at start: up to a lower-precedence operator."""
    depth, _ = depth_map(region)
    level = depth[start] if start < len(region) else 0
    i = start
    while i < len(region):
        ch = region[i]
        if depth[i] < level:
            return i
        if depth[i] == level and (ch in ";," or region.startswith(
                (" ^ ", " | ", " || ", " ? ", " : "), i)):
            return i
        i += 1
    return i


def mutate(line, operator):
    """New text of the line under an operator, or None where it does not apply."""
    text = line.text
    start = line.region_start
    region = line.region
    statement_end = region.rstrip().endswith(";")

    if operator == "invert-condition":
        if line.kind != "if":
            return None
        open_at = start - 1
        close = match_close(text, open_at)
        if close < 0:
            return None
        condition = text[open_at + 1:close]
        return text[:open_at + 1] + "!(" + condition + ")" + text[close:]

    if operator == "swap-and-or":
        for ops, swap in ((["&&", "||"], {"&&": "||", "||": "&&"}),
                          (["&", "|"], {"&": "|", "|": "&"})):
            found = binary_ops(region, ops)
            if found:
                pos, op = found[0]
                return text[:start + pos] + swap[op] + text[start + pos + len(op):]
        return None

    if operator == "change-comparison":
        swap = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        found = binary_ops(region, ["==", "!=", "<=", ">=", "<", ">"])
        if not found:
            return None
        pos, op = found[0]
        return text[:start + pos] + swap[op] + text[start + pos + len(op):]

    if operator == "off-by-one":
        _, inside = depth_map(region)
        for m in re.finditer(r"(?<![\w'.$])(\d+)(?![\w'.])|'d(\d+)", region):
            if m.start() in inside:
                continue
            group = 1 if m.group(1) is not None else 2
            value = int(m.group(group))
            a, b = m.start(group), m.end(group)
            return text[:start + a] + str(value + 1) + text[start + b:]
        return None

    if operator == "drop-term":
        found = binary_ops(region, ["^", "|", "||"])
        if not found:
            return None
        pos, op = found[0]
        operand = pos + len(op) + 1
        end = operand_end(region, operand)
        if end <= operand:
            return None
        return text[:start + pos - 1] + text[start + end:]

    if operator == "swap-ternary":
        depth, _ = depth_map(region)
        q = region.find(" ? ")
        if q < 0:
            return None
        level = depth[q]
        a_start = q + 3
        nested = 0
        colon = -1
        for i in range(a_start, len(region)):
            if depth[i] != level:
                continue
            if region.startswith(" ? ", i):
                nested += 1
            elif region.startswith(" : ", i):
                if nested == 0:
                    colon = i
                    break
                nested -= 1
        if colon < 0:
            return None
        b_start = colon + 3
        b_end = -1
        for i in range(b_start, len(region)):
            if depth[i] < level or (depth[i] == level and region[i] in ";,"):
                b_end = i
                break
        if b_end < 0:
            return None
        a_text = region[a_start:colon]
        b_text = region[b_start:b_end]
        swapped = region[:a_start] + b_text + " : " + a_text + region[b_end:]
        return text[:start] + swapped + text[line.region_end:]

    if operator == "reset-value":
        if line.kind != "assign" or not line.in_reset or not statement_end:
            return None
        return stuck(line, None)

    if operator in ("stick-0", "stick-1"):
        if line.kind != "assign" or not statement_end or line.in_reset:
            return None
        return stuck(line, operator[-1])

    raise ValueError(operator)


def applicable(line):
    """Operators that change the line, in list order, with the new text of each. A stuck
    value is used only where no other operator applies."""
    found = []
    for operator in OPERATORS:
        new = mutate(line, operator)
        if new is not None and new != line.text:
            found.append((operator, new))
    logic = [f for f in found if not f[0].startswith("stick")]
    return logic or found


def stuck(line, value):
    """Replace the right-hand side by a constant; value None flips a reset value."""
    members, variables, unpacked = line.enums
    rhs = line.region.rstrip()[:-1].strip()
    name = base_name(line.target)
    if name in variables or rhs in members or re.search(r"_e'\(", rhs) or name.endswith(".mode"):
        return None
    if name in unpacked and "[" not in line.target:
        return None
    same = {"'0": "0", "1'b0": "0", "'1": "1", "1'b1": "1"}
    if value is None:
        flips = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
        new_rhs = flips.get(rhs, "'0")
    else:
        new_rhs = "'" + value
        if same.get(rhs) == value:
            return None
    if new_rhs == rhs:
        return None
    return line.text[:line.region_start] + new_rhs + ";"


def seeded_stream(seed, size=1 << 20):
    """Deterministic bytes for shuf --random-source."""
    out = bytearray()
    counter = 0
    while len(out) < size:
        out += hashlib.sha256(f"{seed}:{counter}".encode()).digest()
        counter += 1
    return bytes(out)


def shuffle(items, seed):
    """Order the items with shuf, reading its randomness from the seeded stream."""
    with tempfile.TemporaryDirectory() as tmp:
        source = os.path.join(tmp, "random")
        listing = os.path.join(tmp, "lines")
        with open(source, "wb") as handle:
            handle.write(seeded_stream(seed))
        with open(listing, "w") as handle:
            handle.write("".join(f"{i}\n" for i in range(len(items))))
        order = subprocess.run(["shuf", f"--random-source={source}", listing], check=True,
                               capture_output=True, text=True).stdout.split()
    return [items[int(i)] for i in order]


def read_table(path):
    header = []
    rows = []
    if not os.path.exists(path):
        return header, rows
    with open(path) as handle:
        for raw in handle:
            line = raw.rstrip("\n")
            if line.startswith("#") or not line.strip():
                header.append(line)
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"{path}: row with {len(fields)} fields: {line}")
            rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def write_table(path, header, rows):
    with open(path, "w") as handle:
        for line in header:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def source_revision(rtl):
    try:
        rev = subprocess.run(["git", "rev-parse", "--short", "HEAD"], capture_output=True,
                             text=True, check=True).stdout.strip()
        dirty = subprocess.run(["git", "status", "--porcelain", rtl], capture_output=True,
                               text=True, check=True).stdout.strip()
        return rev + ("+edits" if dirty else "")
    except (subprocess.CalledProcessError, FileNotFoundError):
        return "unknown"


def unique_lines(path):
    """Stripped lines that occur exactly once in a file."""
    with open(path) as handle:
        stripped = [l.strip() for l in handle.read().split("\n")]
    counts = {}
    for s in stripped:
        counts[s] = counts.get(s, 0) + 1
    return {s for s, n in counts.items() if n == 1}


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants into the table")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="lbist")
    parser.add_argument("--rtl", help="folder of the units, by default the block's")
    parser.add_argument("--table", help="mutant table, by default the block's")
    parser.add_argument("--seed", required=True, help="seed of the shuf random source")
    parser.add_argument("--count", type=int, default=30,
                        help="rows to add in a later draw, half control")
    parser.add_argument("--results", help="last run, for rows that did not build")
    parser.add_argument("--list", action="store_true", help="print the candidate pools only")
    args = parser.parse_args()

    # Take the block's units, folder and table
    global UNITS, DATA_TARGETS, QUOTA, DEFAULT_TEST
    block = BLOCKS[args.block]
    UNITS, DATA_TARGETS, QUOTA, DEFAULT_TEST = (block["units"], block["data"], block["quota"],
                                                block["tests"])
    args.rtl = args.rtl or block["rtl"]
    args.table = args.table or block["table"]
    args.results = args.results or block["results"]
    prefix = block["prefix"]

    # Collect the candidate lines of every unit, keeping those that some operator changes
    pools = {(unit, klass): [] for unit in UNITS for klass in ("control", "data")}
    for unit in UNITS:
        path = os.path.join(args.rtl, unit + ".sv")
        single = unique_lines(path)
        for line in scan_file(unit, path):
            if line.text in single and applicable(line):
                pools[(unit, line.klass())].append(line)
    for unit in UNITS:
        print(f"[draw] {unit}: {len(pools[(unit, 'control')])} control and "
              f"{len(pools[(unit, 'data')])} data candidate lines")
    if args.list:
        for (unit, klass), lines in pools.items():
            for line in lines:
                print(f"{klass}\t{unit}:{line.number}\t{line.kind}\t{line.text}")
        return

    header, rows = read_table(args.table)

    # Retire rows whose line is gone or whose mutant did not build
    last = {}
    if os.path.exists(args.results):
        with open(args.results) as handle:
            for raw in handle:
                fields = raw.rstrip("\n").split("\t")
                if len(fields) >= 2:
                    last[fields[0]] = fields[1]
    for row in rows:
        if row["status"] == "removed":
            continue
        path = os.path.join(args.rtl, row["unit"] + ".sv")
        if row["old_text"] not in unique_lines(path):
            row["status"] = "removed"
            row["reason"] = "line gone or no longer unique"
            print(f"[draw] {row['id']} leaves the table: line gone")
        elif last.get(row["id"]) == "no build":
            row["status"] = "removed"
            row["reason"] = "no build"
            print(f"[draw] {row['id']} leaves the table: no build")

    # Order every pool with shuf
    taken = {(r["unit"], r["old_text"]) for r in rows}
    order = {key: [l for l in shuffle(lines, f"{args.seed}:{key[0]}:{key[1]}")
                   if (l.unit, l.text) not in taken]
             for key, lines in pools.items()}

    # Take the first draw by the unit quotas, and a later one round-robin over the units
    if rows:
        quota = {}
        for klass, count in (("control", args.count - args.count // 2),
                             ("data", args.count // 2)):
            units = [u for u in UNITS if order[(u, klass)]]
            for n in range(count):
                key = (units[n % len(units)], klass)
                quota[key] = quota.get(key, 0) + 1
    else:
        quota = {(u, "control"): c for u, (c, _) in QUOTA.items()}
        quota.update({(u, "data"): d for u, (_, d) in QUOTA.items()})
    drawn = []
    for unit in UNITS:
        for klass in ("control", "data"):
            want = quota.get((unit, klass), 0)
            if len(order[(unit, klass)]) < want:
                sys.exit(f"{unit} has only {len(order[(unit, klass)])} {klass} lines")
            for line in order[(unit, klass)][:want]:
                choices = applicable(line)
                operator, new = choices[len(drawn) % len(choices)]
                drawn.append((line, klass, operator, new))

    # Append them with fresh identifiers
    number = max([int(r["id"][1:]) for r in rows] + [0])
    if not header:
        header = [
            "# Deliberate test bugs: one-line RTL faults for mutation testing.",
            f"# make mutants applies each row to its own copy of rtl/ under "
            f"{os.path.dirname(args.results)}/,",
            "# never to the product, and runs the named test against it. Rows are drawn by",
            "# scripts/draw_mutants.py and are only ever added. A row leaves (status removed)",
            "# only when its mutant does not build or its line is gone.",
        ]
    header.append(f"# draw seed {args.seed}: {len(drawn)} rows from RTL revision "
                  f"{source_revision(args.rtl)}")
    for line, klass, operator, new in drawn:
        number += 1
        testbench, test, seed = DEFAULT_TEST[line.unit]
        rows.append({
            "id": f"{prefix}{number:02d}", "unit": line.unit, "class": klass, "operator": operator,
            "old_text": line.text, "new_text": new.strip(), "testbench": testbench,
            "test": test, "seed": seed, "status": "active", "reason": "-",
        })
        print(f"[draw] {prefix}{number:02d} {line.unit}:{line.number} {klass} {operator}")
    write_table(args.table, header, rows)
    print(f"[draw] table {args.table} has {len(rows)} rows")


if __name__ == "__main__":
    main()
