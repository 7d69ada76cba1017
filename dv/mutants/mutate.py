# ============================================================================
# mutate.py : candidate lines, fault operators and test choice
# ============================================================================

import re
import zlib

# Test expected to catch a fault in each file (first matching prefix wins)
TESTS = [
    ("rtl/common/hly_fifo.sv", "common_fifo"),
    ("rtl/common/hly_arb.sv", "common_arb"),
    ("rtl/common/hly_rf_1r1w.sv", "common_ram"),
    ("rtl/common/hly_sram_sp.sv", "common_ram"),
    ("rtl/common/", "common_misc"),
    ("rtl/host/hly_host_mux.sv", "host_uncached_1"),
    ("rtl/host/hly_host_rob.sv", "host_rob"),
    ("rtl/host/", "host_bursts_1"),
    ("rtl/xbar/", "xbar_smoke"),
    ("rtl/mem/hly_mem_coal.sv", "mem_port_coalesce"),
    ("rtl/mem/", "mem_port_traffic"),
    ("rtl/slice/hly_secded_", "slice_ecc_single"),
    ("rtl/slice/hly_slice_fix.sv", "slice_ecc_single"),
    ("rtl/slice/hly_slice_wbb.sv", "slice_wbb_full"),
    ("rtl/slice/hly_slice_pend.sv", "slice_pend_full"),
    ("rtl/slice/hly_slice_mshr.sv", "slice_collide_line"),
    ("rtl/slice/", "slice_random"),
    ("rtl/stash/hly_stash_track.sv", "track_random_1"),
    ("rtl/stash/hly_stash_rx.sv", "stash_rx_random_1"),
    ("rtl/stash/hly_stash_crc", "stash_rx_random_1"),
    ("rtl/stash/hly_stash_stage.sv", "stash_rx_random_1"),
    ("rtl/stash/hly_stash_issue.sv", "stash_rec_random_1"),
    ("rtl/stash/hly_stash_retire.sv", "stash_rec_random_1"),
    ("rtl/stash/hly_stash_rec.sv", "stash_rec_random_1"),
    ("rtl/stash/", "top_stash_basic"),
    ("rtl/ring/hly_ring_ptr.sv", "ring_ptr"),
    ("rtl/ring/hly_ring_decide.sv", "ring_mgr_two_port_random_1"),
    ("rtl/ring/hly_ring_edge.sv", "ring_mgr_two_port_random_1"),
    ("rtl/ring/hly_ring_seg.sv", "ring_mgr_cap_random_1"),
    ("rtl/ring/", "ring_mgr_random_1"),
    ("rtl/maint/", "maint_unit"),
    ("rtl/regs/hly_regs_cap.sv", "regs_capture"),
    ("rtl/regs/hly_events.sv", "regs_events"),
    ("rtl/regs/", "regs_unit"),
    ("rtl/top/", "top_regs"),
]

SKIP = re.compile(
    r"^\s*(logic|input|output|inout|localparam|parameter|typedef|wire|reg|"
    r"int|genvar|import|module|endmodule|function|endfunction|task|endtask|"
    r"for|generate|endgenerate|case|unique|priority|endcase|default|end|"
    r"begin|else\s+begin|end\s+else|\.|\)|`)"
)

TERM = r"(?:!|~)?[A-Za-z_][\w.]*(?:\[[^\[\]]*\])*"


def test_for(path):
    for prefix, test in TESTS:
        if path.startswith(prefix):
            return test
    raise SystemExit(f"no test for {path}")


def split_comment(text):
    at = text.find("//")
    return (text, "") if at < 0 else (text[:at], text[at:])


# ============================================================================
# Fault operators, in a fixed order
# ============================================================================


def op_invert(code):
    m = re.search(r"\bif \(", code)
    if not m:
        return None
    depth = 0
    for at in range(m.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[at], 0)
        if depth == 0:
            inner = code[m.end():at]
            return code[:m.end()] + "!(" + inner + ")" + code[at:]
    return None


def op_equal(code):
    m = re.search(r" (==|!=) ", code)
    if not m:
        return None
    swap = " != " if m.group(1) == "==" else " == "
    return code[:m.start()] + swap + code[m.end():]


def op_constant(code):
    m = re.search(r"\b(\d+)'([dhb])([0-9a-fA-F_]+)\b", code)
    if m:
        width, base = int(m.group(1)), {"d": 10, "h": 16, "b": 2}[m.group(2)]
        value = (int(m.group(3).replace("_", ""), base) + 1) % (1 << width)
        digits = {10: str(value), 16: f"{value:x}", 2: f"{value:b}"}[base]
        return code[:m.start()] + f"{width}'{m.group(2)}{digits}" + code[m.end():]
    m = re.search(r" ([+-]) (\d+)\b(?!'|\)')", code)
    if m:
        return code[:m.start()] + f" {m.group(1)} {int(m.group(2)) + 1}" + code[m.end():]
    return None


def op_and_or(code):
    m = re.search(r"&&|\|\|", code) or re.search(r" (&|\|) ", code)
    if not m:
        return None
    swap = {"&&": "||", "||": "&&", " & ": " | ", " | ": " & "}[m.group(0)]
    return code[:m.start()] + swap + code[m.end():]


def op_drop(code):
    m = re.search(r" (?:&&|\|\||&|\|) " + TERM + r"(?=[);\s])", code)
    if not m:
        return None
    return code[:m.start()] + code[m.end():]


def op_stick(code, key):
    m = re.match(r"^(\s*(?:assign\s+)?" + TERM + r"\s*(?:<=|=)\s*)(.+);\s*$", code)
    if not m or re.fullmatch(r"'[01]|\d*'[bdh][0-9a-fA-F_]+", m.group(2).strip()):
        return None
    value = "'1" if key % 2 else "'0"
    return m.group(1) + value + ";"


OPERATORS = ["invert", "equal", "constant", "and_or", "drop", "stick"]


def faults(code, key):
    found = []
    for name in OPERATORS:
        new = op_stick(code, key) if name == "stick" else globals()["op_" + name](code)
        if new is not None and new != code:
            found.append(new)
    return found


def fault(path, line, text):
    code, comment = split_comment(text)
    key = zlib.crc32(f"{path}:{line}".encode())
    choices = faults(code, key)

    # A stuck value only where no operator changes the logic itself
    if len(choices) > 1 and op_stick(code, key) in choices:
        choices.remove(op_stick(code, key))
    new = choices[key % len(choices)]
    return text.strip(), (new + comment).strip()


# ============================================================================
# Candidate lines
# ============================================================================


def candidates(path):
    in_assert = False
    in_always = False
    depth = 0
    for number, text in enumerate(open(path).read().split("\n"), 1):
        code, _ = split_comment(text)
        if code.strip().startswith("`ifndef SYNTHESIS"):
            in_assert = True
        if in_assert:
            if code.strip().startswith("`endif"):
                in_assert = False
            continue
        if re.match(r"\s*always_(ff|comb)\b", code):
            in_always, depth = True, 0
        opened = len(re.findall(r"\bbegin\b", code))
        closed = len(re.findall(r"\bend\b", code))
        depth += opened - closed
        always_line = in_always
        if in_always and depth <= 0 and (closed or ";" in code):
            in_always = False

        if not code.strip() or SKIP.match(code) or "$" in code:
            continue
        if re.search(r"\bif \(!i_rst_n\)", code):
            continue
        if re.match(r"\s*always_(ff|comb)\b", code) or re.search(r"\bfor \(", code):
            continue
        if not faults(code, 0) and not faults(code, 1):
            continue
        control = always_line and (
            re.search(r"\bif \(", code)
            or re.search(r" (==|!=|<|>|>=) ", code)
            or re.match(r"\s*[A-Za-z_]\w*_(r|nxt)\b", code)
        )
        yield number, "control" if control else "other"


# ============================================================================
# Apply a row to a file
# ============================================================================


def apply(path, line, old, new):
    """Replace the row's line, or the nearest line with its text when the file
    has moved; returns the line used, or 0 when the text is gone."""
    lines = open(path).read().split("\n")
    used = 0

    # Spacing inside a line may change when the file is reformatted
    def same_text(text):
        return text.split() == old.split()

    if 0 < line <= len(lines) and same_text(lines[line - 1]):
        used = line
    else:
        same = [n for n, t in enumerate(lines, 1) if same_text(t)]
        if same:
            used = min(same, key=lambda n: abs(n - line))
    if used:
        text = lines[used - 1]
        lines[used - 1] = text[: len(text) - len(text.lstrip())] + new
        open(path, "w").write("\n".join(lines))
    return used
