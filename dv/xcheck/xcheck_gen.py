#!/usr/bin/env python3
"""Turns a cross-check case file into the program header and the testbench inputs."""
import sys
from pathlib import Path

FLAG_BITS = {"V": 0, "R": 1, "W": 2, "X": 3, "U": 4, "G": 5, "A": 6, "D": 7}
RAM_BASE = 0x80000000
RAM_END = 0x88000000


def fail(path, line_number, message):
    sys.exit(f"{path}:{line_number}: {message}")


def pte_value(ppn, flags, high):
    value = (high << 54) | (ppn << 10)
    for flag in flags.replace("-", ""):
        value |= 1 << FLAG_BITS[flag]
    return value


def parse(path):
    case = {"ptes": {}, "accesses": [], "code": {}}
    for line_number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        key, args = words[0], words[1:]
        try:
            if key == "root":
                case["root"] = int(args[0], 16)
            elif key == "asid":
                case["asid"] = int(args[0], 16)
            elif key == "data":
                case["data"] = (int(args[0], 16), int(args[1], 16))
            elif key == "code":
                case["code"][args[0]] = int(args[1], 16)
            elif key == "pte":
                address, ppn, flags = int(args[0], 16), int(args[1], 16), args[2]
                high = int(args[3].split("=")[1], 16) if len(args) > 3 else 0
                if address % 8 or not RAM_BASE <= address < RAM_END:
                    fail(path, line_number, "PTE address must be aligned and in RAM")
                if address in case["ptes"]:
                    fail(path, line_number, "PTE address given twice")
                if set(flags) - set(FLAG_BITS) - {"-"} or high >> 10 or ppn >> 44:
                    fail(path, line_number, "bad PTE fields")
                case["ptes"][address] = pte_value(ppn, flags, high)
            elif key == "access":
                va = int(args[0], 16)
                if va % 8 or args[1] not in ("load", "store") or args[2] not in ("S", "U"):
                    fail(path, line_number, "access needs an aligned VA, load or store, S or U")
                case["accesses"].append((va, args[1] == "store", args[2] == "U",
                                         int(args[3]), int(args[4])))
            else:
                fail(path, line_number, f"unknown keyword {key}")
        except (IndexError, ValueError):
            fail(path, line_number, "malformed line")
    for key in ("root", "asid", "data"):
        if key not in case:
            sys.exit(f"{path}: no {key} line")
    if set(case["code"]) != {"S", "U"} or not case["accesses"]:
        sys.exit(f"{path}: needs code S, code U and at least one access")
    return case


def write_header(case, out):
    tables = sorted({address >> 12 for address in case["ptes"]} | {case["root"]})
    lines = [
        "// Generated from the cross-check case file",
        f"#define XC_ROOT_PPN  0x{case['root']:x}ULL",
        f"#define XC_ASID      0x{case['asid']:x}ULL",
        f"#define XC_DATA_BASE 0x{case['data'][0]:x}ULL",
        f"#define XC_DATA_END  0x{case['data'][1]:x}ULL",
        f"#define XC_CODE_S_VA 0x{case['code']['S']:x}ULL",
        f"#define XC_CODE_U_VA 0x{case['code']['U']:x}ULL",
        "",
        "static const uint64_t xc_table_ppns[] = {",
        *[f"  0x{ppn:x}ULL," for ppn in tables],
        "};",
        "",
        "static const struct xc_pte xc_ptes[] = {",
        *[f"  {{0x{a:x}ULL, 0x{v:016x}ULL}}," for a, v in sorted(case["ptes"].items())],
        "};",
        "",
        "static const struct xc_access xc_accesses[] = {",
        *[f"  {{0x{va:016x}ULL, {int(st)}, {int(user)}, {sum_}, {mxr}}},"
          for va, st, user, sum_, mxr in case["accesses"]],
        "};",
    ]
    (out / "xcheck_case.h").write_text("\n".join(lines) + "\n")


def write_testbench_inputs(case, out):
    memory = [f"{address:014x} {value:016x}" for address, value in sorted(case["ptes"].items())]
    (out / "xcheck_mem.hex").write_text("\n".join(memory) + "\n")
    lines = [f"{case['root']:011x} {case['asid']:04x} {len(case['accesses'])}"]
    for va, store, user, sum_, mxr in case["accesses"]:
        lines.append(f"{va:016x} {int(store)} {int(user)} {sum_} {mxr}")
    (out / "xcheck_access.txt").write_text("\n".join(lines) + "\n")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: xcheck_gen.py CASE_FILE OUT_DIR")
    case = parse(sys.argv[1])
    out = Path(sys.argv[2])
    out.mkdir(parents=True, exist_ok=True)
    write_header(case, out)
    write_testbench_inputs(case, out)


if __name__ == "__main__":
    main()
