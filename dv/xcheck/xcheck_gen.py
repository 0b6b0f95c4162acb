#!/usr/bin/env python3
"""Turns cross-check case files into the program header and the testbench inputs."""
import sys
from itertools import combinations, permutations
from pathlib import Path

FLAG_BITS = {"V": 0, "R": 1, "W": 2, "X": 3, "U": 4, "G": 5, "A": 6, "D": 7}
MODES = {"sv39": 8, "sv48": 9}
KINDS = {"load": 0, "store": 1, "fetch": 2}
RAM_BASE = 0x80000000
RAM_END = 0x88000000

# A text slot holds one lui with a 20-bit slot number
MAX_TEXT_SLOTS = 1 << 19


def fail(path, line_number, message):
    sys.exit(f"{path}:{line_number}: {message}")


def pte_value(ppn, flags, high):
    value = (high << 54) | (ppn << 10)
    for flag in flags.replace("-", ""):
        value |= 1 << FLAG_BITS[flag]
    return value


def parse_region(args):
    base, end = int(args[0], 16), int(args[1], 16)
    if base % 4096 or end % 4096 or not RAM_BASE <= base < end <= RAM_END:
        raise ValueError
    return base, end


def parse(path):
    space = {"ptes": {}, "accesses": [], "code": {}, "path": path}
    for line_number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        key, args = words[0], words[1:]
        try:
            if key == "satp":
                if args[0] not in MODES:
                    fail(path, line_number, "satp mode must be sv39 or sv48")
                space["mode"] = args[0]
                space["root"] = int(args[1], 16)
                space["asid"] = int(args[2], 16)
            elif key in ("data", "text"):
                space[key] = parse_region(args)
            elif key == "code":
                space["code"][args[0]] = int(args[1], 16)
            elif key == "pte":
                address, ppn, flags = int(args[0], 16), int(args[1], 16), args[2]
                high = int(args[3].split("=")[1], 16) if len(args) > 3 else 0
                if address % 8 or not RAM_BASE <= address < RAM_END:
                    fail(path, line_number, "PTE address must be aligned and in RAM")
                if address in space["ptes"]:
                    fail(path, line_number, "PTE address given twice")
                if set(flags) - set(FLAG_BITS) - {"-"} or high >> 10 or ppn >> 44:
                    fail(path, line_number, "bad PTE fields")
                space["ptes"][address] = pte_value(ppn, flags, high)
            elif key == "access":
                va = int(args[0], 16)
                if va % 8 or args[1] not in KINDS or args[2] not in ("S", "U"):
                    fail(path, line_number,
                         "access needs an aligned VA, load, store or fetch, S or U")
                space["accesses"].append((va, KINDS[args[1]], args[2] == "U",
                                          int(args[3]), int(args[4])))
            else:
                fail(path, line_number, f"unknown keyword {key}")
        except (IndexError, ValueError):
            fail(path, line_number, "malformed line")
    for key in ("mode", "data", "text"):
        if key not in space:
            sys.exit(f"{path}: no {'satp' if key == 'mode' else key} line")
    if set(space["code"]) != {"S", "U"} or not space["accesses"]:
        sys.exit(f"{path}: needs code S, code U and at least one access")
    return space


def check_spaces(spaces):
    first = spaces[0]
    for space in spaces[1:]:
        for key in ("data", "text", "code"):
            if space[key] != first[key]:
                sys.exit(f"{space['path']}: {key} differs from {first['path']}")
    for one, other in combinations(spaces, 2):
        if one["asid"] == other["asid"]:
            sys.exit(f"{other['path']}: ASID also used by {one['path']}")
        shared = set(one["ptes"]) & set(other["ptes"])
        if shared:
            sys.exit(f"{other['path']}: PTE at 0x{min(shared):x} also in {one['path']}")
    data, text = first["data"], first["text"]
    if data[0] < text[1] and text[0] < data[1]:
        sys.exit(f"{first['path']}: data and text overlap")
    if (text[1] - text[0]) // 8 > MAX_TEXT_SLOTS:
        sys.exit(f"{first['path']}: text region is too large")


def walk(space, va):
    """Leaf PTE, level and global bit of a VA, or None when it has no leaf."""
    levels = 3 if space["mode"] == "sv39" else 4
    top = 12 + 9 * levels - 1
    if va >> top not in (0, (1 << (64 - top)) - 1):
        return None
    table = space["root"]
    is_global = False
    for level in reversed(range(levels)):
        pte = space["ptes"].get(table * 4096 + (va >> (12 + 9 * level) & 0x1ff) * 8, 0)
        if not pte & 1 << FLAG_BITS["V"]:
            return None
        is_global |= bool(pte & 1 << FLAG_BITS["G"])
        if pte & (1 << FLAG_BITS["R"] | 1 << FLAG_BITS["X"]):
            return pte, level, is_global
        table = pte >> 10 & ((1 << 44) - 1)
    return None


# A global page belongs to every ASID, so the cluster may answer an access in
# one case from a global entry that another case filled
def check_globals(spaces):
    for one, other in permutations(spaces, 2):
        for va, *_ in other["accesses"]:
            leaf = walk(one, va)
            if leaf and leaf[2] and walk(other, va) != leaf:
                sys.exit(f"{other['path']}: VA 0x{va:x} is in a global page of {one['path']}"
                         " and maps differently")


def write_header(spaces, out):
    first = spaces[0]
    ptes = {}
    tables = set()
    for space in spaces:
        ptes.update(space["ptes"])
        tables |= {address >> 12 for address in space["ptes"]} | {space["root"]}
    accesses = [(number, access) for number, space in enumerate(spaces)
                for access in space["accesses"]]
    lines = [
        "// Generated from the cross-check case files",
        f"#define XC_DATA_BASE 0x{first['data'][0]:x}ULL",
        f"#define XC_DATA_END  0x{first['data'][1]:x}ULL",
        f"#define XC_TEXT_BASE 0x{first['text'][0]:x}ULL",
        f"#define XC_TEXT_END  0x{first['text'][1]:x}ULL",
        f"#define XC_RAM_BASE  0x{RAM_BASE:x}ULL",
        f"#define XC_RAM_END   0x{RAM_END:x}ULL",
        f"#define XC_CODE_S_VA 0x{first['code']['S']:x}ULL",
        f"#define XC_CODE_U_VA 0x{first['code']['U']:x}ULL",
        "",
        "static const struct xc_space xc_spaces[] = {",
        *[f"  {{{MODES[s['mode']]}ULL, 0x{s['asid']:x}ULL, 0x{s['root']:x}ULL}},"
          for s in spaces],
        "};",
        "",
        "static const uint64_t xc_table_ppns[] = {",
        *[f"  0x{ppn:x}ULL," for ppn in sorted(tables)],
        "};",
        "",
        "static const struct xc_pte xc_ptes[] = {",
        *[f"  {{0x{a:x}ULL, 0x{v:016x}ULL}}," for a, v in sorted(ptes.items())],
        "};",
        "",
        "static const struct xc_access xc_accesses[] = {",
        *[f"  {{0x{va:016x}ULL, {number}, {kind}, {int(user)}, {sum_}, {mxr}}},"
          for number, (va, kind, user, sum_, mxr) in accesses],
        "};",
    ]
    (out / "xcheck_case.h").write_text("\n".join(lines) + "\n")


def write_testbench_inputs(spaces, out):
    ptes = {}
    for space in spaces:
        ptes.update(space["ptes"])
    memory = [f"{address:014x} {value:016x}" for address, value in sorted(ptes.items())]
    (out / "xcheck_mem.hex").write_text("\n".join(memory) + "\n")
    total = sum(len(space["accesses"]) for space in spaces)
    lines = [f"{len(spaces)} {total}"]
    for space in spaces:
        lines.append(f"{MODES[space['mode']]:x} {space['root']:011x} {space['asid']:04x}")
    for number, space in enumerate(spaces):
        for va, kind, user, sum_, mxr in space["accesses"]:
            lines.append(f"{number} {va:016x} {kind} {int(user)} {sum_} {mxr}")
    (out / "xcheck_access.txt").write_text("\n".join(lines) + "\n")


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: xcheck_gen.py CASE_FILE... OUT_DIR")
    spaces = [parse(path) for path in sys.argv[1:-1]]
    check_spaces(spaces)
    check_globals(spaces)
    out = Path(sys.argv[-1])
    out.mkdir(parents=True, exist_ok=True)
    write_header(spaces, out)
    write_testbench_inputs(spaces, out)


if __name__ == "__main__":
    main()
