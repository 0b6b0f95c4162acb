#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv.

Usage: draw.py [--draw N] [--count N] [--files FILE ...]

Draw 1 made the first 30 rows. A later draw (N > 1) only appends rows, on
lines that no row of the table uses yet. With --files, only lines of the
named RTL files are drawn.
"""
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

AREAS = ["rtl/core", "rtl/slice", "rtl/walk", "rtl/shootdown", "rtl/common", "rtl/pkg"]
TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status", "reason"]

# unit (a folder of dv/unit, or common) and the test first named for its rows
UNITS = {
    "gdt_l1_tlb": ("l1_shadow", "l1_shadow_random_12"),
    "gdt_shadow_buffer": ("l1_shadow", "l1_shadow_random_12"),
    "gdt_shadow_promote": ("l1_shadow", "l1_shadow_random_12"),
    "gdt_order_matrix": ("l1_shadow", "l1_shadow_random_12"),
    "gdt_hit_pick": ("l1_shadow", "l1_shadow_random_12"),
    "gdt_core_tlb": ("core_tlb", "core_tlb_random_1"),
    "gdt_fence_slot": ("core_tlb", "core_tlb_fence_1"),
    "gdt_miss_handler": ("miss", "miss_random_1"),
    "gdt_miss_insert": ("miss", "miss_random_1"),
    "gdt_miss_oldest": ("miss", "miss_random_1"),
    "gdt_miss_refill": ("miss", "miss_random_1"),
    "gdt_miss_entries": ("miss", "miss_random_1"),
    "gdt_miss_waiters": ("miss", "miss_random_1"),
    "gdt_miss_walk_req": ("miss", "miss_random_1"),
    "gdt_miss_result": ("miss", "miss_random_ad_1"),
    "gdt_miss_lookup": ("miss", "miss_random_1"),
    "gdt_miss_answer": ("miss", "miss_random_1"),
    "gdt_l2_slice": ("slice", "slice_random_3"),
    "gdt_slice_book": ("slice", "slice_random_3"),
    "gdt_slice_probe": ("slice", "slice_random_3"),
    "gdt_slice_fill": ("slice", "slice_random_3"),
    "gdt_slice_filter": ("slice", "slice_random_3"),
    "gdt_slice_promo": ("slice", "slice_random_3"),
    "gdt_slice_xbar": ("slice", "slice_xbar_13"),
    "gdt_walk_scheduler": ("walk", "walk_random_stress_2"),
    "gdt_axi_master": ("axi", "axi_random_2"),
    "gdt_walk_contexts": ("walk", "walk_random_stress_2"),
    "gdt_walk_atomic": ("walk", "walk_ad_random_stress_2"),
    "gdt_walk_alloc": ("walk", "walk_random_stress_2"),
    "gdt_walk_fence": ("walk", "walk_random_stress_2"),
    "gdt_walk_gpa_record": ("walk", "walk_random_stress_2"),
    "gdt_walk_cache_ports": ("walk", "walk_random_stress_2"),
    "gdt_walk_results": ("walk", "walk_random_stress_2"),
    "gdt_walk_cache": ("walk_cache", "walk_cache_random_1"),
    "gdt_walker": ("walker", "walker_random_2"),
    "gdt_shootdown_engine": ("engine", "engine_random_5"),
    "gdt_fabric_port": ("fabric", "fabric_random_1"),
    "gdt_fabric_port_rx": ("fabric", "fabric_random_1"),
    "gdt_fabric_port_tx": ("fabric", "fabric_random_1"),
    "gdt_fabric_port_table": ("fabric", "fabric_random_1"),
    "gdt_inv_switch": ("switch", "switch_root_ratios_1"),
    "gdt_inv_tree": ("tree", "tree_release_1"),
    "gdt_apb_regs": ("apb_regs", "apb_regs_random_3"),
    "gdt_fifo": ("common", "slice_random_3"),
    "gdt_rr_arb": ("common", "walk_random_stress_2"),
    "gdt_ram_1p": ("common", "slice_random_3"),
    "gdt_rst_sync": ("top", "top_reset_mid"),
    "gdt_xlate_pkg": ("top", "top_smoke"),
}

# Lines that hold no logic of their own
SKIP = re.compile(
    r"^\s*(input|output|inout|parameter|localparam|typedef|module|import|function|task|"
    r"logic|genvar|for\s*\(|always_ff|always_comb|`|\$|assert|assume|cover)\b"
)
RESET = re.compile(r"\brst_ni\b")

# Name parts that mark control logic (state machines, handshakes, squash,
# retire and epoch compares, counters, arbitration)
CONTROL = {
    "state", "ctrl", "valid", "ready", "fire", "ack", "accept", "admit", "busy", "done",
    "squash", "squashed", "retire", "retired", "epoch", "kill", "drop", "abandon",
    "abandoned", "flush", "count", "cnt", "credit", "ptr", "head", "tail", "step",
    "phase", "timer", "wait", "pending", "grant", "arb", "want", "take", "oldest",
    "older", "age", "issue", "alloc", "free", "full", "empty", "push", "pop", "stall",
    "advance", "lock", "slot", "load", "run", "running", "active", "start", "drain",
    "sweep", "window", "bank", "conflict",
}


def is_control(code):
    parts = []
    for word in re.findall(r"[A-Za-z_][A-Za-z0-9_]*", code):
        for part in word.split("_"):
            parts += re.findall(r"[A-Z]?[a-z0-9]+|[A-Z]+(?![a-z])", part)
    return any(part.lower() in CONTROL for part in parts)


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def candidate_lines(path):
    """(line number, text) of each line that holds simulated logic."""
    lines = open(path).read().split("\n")
    stack = []  # True where the current conditional region is not simulated
    out = []
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            stack.append(True)
            continue
        if stripped.startswith("`ifdef SYNTHESIS"):
            stack.append(True)
            continue
        if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
            stack.append(False)
            continue
        if stripped.startswith("`else") and stack:
            stack[-1] = not stack[-1]
            continue
        if stripped.startswith("`endif") and stack:
            stack.pop()
            continue
        if any(stack):
            continue
        code = code_part(text)
        if not code.strip() or SKIP.match(code) or RESET.search(code):
            continue
        out.append((number, text))
    return out


def ternary_arms(code):
    """Span of the two arms of the first ternary on the line, if it closes there."""
    start = code.find("?")
    if start < 0:
        return None
    depth = 0
    colon = None
    nested = 0
    for i in range(start + 1, len(code)):
        c = code[i]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
            if depth < 0:
                return (start, colon, i) if colon else None
        elif c == "?" and depth == 0:
            nested += 1
        elif c == ":" and depth == 0:
            if nested:
                nested -= 1
            elif colon is None:
                colon = i
        elif c in ";," and depth == 0:
            return (start, colon, i) if colon else None
    return None


def swap_ternary(code):
    span = ternary_arms(code)
    if not span:
        return None
    start, colon, end = span
    first = code[start + 1 : colon].strip()
    second = code[colon + 1 : end].strip()
    if not first or not second or first == second:
        return None
    return code[: start + 1] + " " + second + " : " + first + code[end:]


def invert_if(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for i in range(match.end() - 1, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                inner = code[match.end() : i]
                return code[: match.end()] + "!(" + inner + ")" + code[i:]
    return None


def operand_end(code, pos):
    """End of a simple operand that starts at pos, or None."""
    i = pos
    while i < len(code) and code[i] in " !~":
        i += 1
    if i < len(code) and code[i] == "(":
        depth = 0
        for j in range(i, len(code)):
            depth += code[j] == "("
            depth -= code[j] == ")"
            if depth == 0:
                return j + 1
        return None
    match = re.match(r"[\w.']+(\s*\[[^\]]*\])*(\.[\w]+)*(\([^()]*\))?", code[i:])
    return i + match.end() if match else None


def drop_or_term(code):
    for match in re.finditer(r"\s*\|\|", code):
        end = operand_end(code, match.end())
        if end is None:
            continue
        rest = code[end:].lstrip()
        if rest[:1] in (")", ";", "?") or rest.startswith("||"):
            return code[: match.start()] + code[end:]
    return None


def replace_first(pattern, repl):
    def apply(code):
        new, count = re.subn(pattern, repl, code, count=1)
        return new if count else None

    return apply


# The fixed list of operators, in the order the pick uses
OPERATORS = [
    ("eq_to_ne", replace_first(r"==", "!=")),
    ("ne_to_eq", replace_first(r"!=", "==")),
    ("and_to_or", replace_first(r"&&", "||")),
    ("or_to_and", replace_first(r"\|\|", "&&")),
    ("bitand_to_bitor", replace_first(r" & ", " | ")),
    ("bitor_to_bitand", replace_first(r" \| ", " & ")),
    ("swap_ternary", swap_ternary),
    ("plus_to_minus", replace_first(r"\+ 1('b1)?\b", r"- 1\1")),
    ("minus_to_plus", replace_first(r"- 1('b1)?\b", r"+ 1\1")),
    ("invert_if", invert_if),
    ("drop_not", replace_first(r"!(?=[\w(])", "")),
    ("one_to_zero", replace_first(r"1'b1", "1'b0")),
    ("zero_to_one", replace_first(r"1'b0", "1'b1")),
    ("lt_to_le", replace_first(r" < ", " <= ")),
    ("gt_to_ge", replace_first(r" > ", " >= ")),
    ("ge_to_gt", replace_first(r" >= ", " > ")),
    ("drop_or_term", drop_or_term),
]


def faults(text):
    """Every (operator, new line) that changes the line."""
    code = code_part(text)
    comment = text[len(code) :]
    out = []
    for name, apply in OPERATORS:
        new = apply(code)
        if new and new != code:
            out.append((name, new + comment))
    return out


def random_source(draw):
    seed = f"gooding-tlb mutants draw {draw}".encode()
    data = b"".join(hashlib.sha256(seed + i.to_bytes(4, "big")).digest() for i in range(4096))
    handle = tempfile.NamedTemporaryFile(delete=False)
    handle.write(data)
    handle.close()
    return handle.name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--draw", type=int, default=1)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--files", nargs="+", metavar="FILE",
                        help="draw only from these RTL files (paths from the repository root)")
    args = parser.parse_args()
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

    rows = []
    if os.path.exists(TABLE):
        rows = [line.split("\t") for line in open(TABLE).read().splitlines()[1:] if line]
    if args.draw == 1 and rows:
        sys.exit(f"{TABLE} exists already; a later draw takes --draw N")
    used = {(row[2], row[3]) for row in rows}

    # source files, in area and name order
    paths = [f"{area}/{name}" for area in AREAS for name in sorted(os.listdir(area))
             if name.endswith(".sv")]
    if args.files:
        missing = sorted(set(args.files) - set(paths))
        if missing:
            sys.exit(f"not an RTL file of the drawn areas: {' '.join(missing)}")
        paths = [path for path in paths if path in args.files]

    # candidates, in file and line order, as "file:line"
    candidates = []
    for path in paths:
        for number, text in candidate_lines(path):
            if faults(text) and (path, str(number)) not in used:
                candidates.append(f"{path}:{number}")

    source = random_source(args.draw)
    try:
        shuffled = subprocess.run(
            ["shuf", f"--random-source={source}"],
            input="\n".join(candidates) + "\n",
            capture_output=True,
            text=True,
            check=True,
        ).stdout.split()
    finally:
        os.unlink(source)

    # half control, half data, in drawn order
    quota = {"control": args.count // 2, "data": args.count - args.count // 2}
    next_id = max((int(row[0]) for row in rows), default=0) + 1
    for item in shuffled:
        path, number = item.rsplit(":", 1)
        text = open(path).read().split("\n")[int(number) - 1]
        kind = "control" if is_control(code_part(text)) else "data"
        if quota[kind] == 0:
            continue
        quota[kind] -= 1
        options = faults(text)
        digest = hashlib.sha256(item.encode()).digest()
        _, new = options[int.from_bytes(digest[:4], "big") % len(options)]
        module = os.path.basename(path)[:-3]
        unit, test = UNITS[module]
        rows.append([str(next_id), unit, path, number, kind, text.strip(), new.strip(), test, "", ""])
        next_id += 1
        if not any(quota.values()):
            break

    with open(TABLE, "w") as table:
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row) + "\n")
    print(f"{TABLE}: {len(rows)} rows")


if __name__ == "__main__":
    main()
