#!/usr/bin/env python3
"""Run the rows of dv/mutants/mutants.tsv, each on its own copy of rtl/.

Usage: run_mutants.py [--units "u1 u2 ..."] [--record] [id ...]
       run_mutants.py --relocate

Each test runs through dv/run_tests.sh, which takes the simulator command from
SIM_CMD. BUILD_CHECK is the command that elaborates the mutated RTL and
EQUIV_CMD the equivalence checker that proves the rows marked equivalent (all
three come from the make fragment). Copies go to $BUILD_DIR/mutants. Exit status is 1 when a selected row survives without a
waiver or a passing proof, is stale, does not build, times out, or names a
test that fails on the unchanged RTL.
"""
import argparse
import concurrent.futures
import os
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.realpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = os.path.join(ROOT, "dv/mutants/mutants.tsv")
RUN_TESTS = os.path.join(ROOT, "dv/run_tests.sh")
JOBS = int(os.environ.get("MUTANT_JOBS", "4"))
MAX_WAIVED = 2
BASELINE_LIMIT = 600


def env_command(name):
    value = os.environ.get(name, "").strip()
    if not value:
        sys.exit(f"mutants: {name} is not set")
    return shlex.split(value)


def read_table():
    lines = open(TABLE).read().splitlines()
    header = lines[0].split("\t")
    rows = []
    for line in lines[1:]:
        if line.strip():
            cells = line.split("\t")
            rows.append(dict(zip(header, cells + [""] * (len(header) - len(cells)))))
    return header, rows


def write_table(header, rows):
    with open(TABLE, "w") as table:
        table.write("\t".join(header) + "\n")
        for row in rows:
            table.write("\t".join(row[column] for column in header) + "\n")


def test_names():
    result = subprocess.run([RUN_TESTS, "--names"], stdout=subprocess.PIPE, text=True, check=True)
    return set(result.stdout.split())


def make_tree(path, row=None):
    """Copy of rtl/ with the row applied, and the repository's dv/ beside it."""
    shutil.rmtree(path, ignore_errors=True)
    os.makedirs(path)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(path, "rtl"))
    os.symlink(os.path.join(ROOT, "dv"), os.path.join(path, "dv"))
    if row is None:
        return
    target = os.path.join(path, row["file"])
    lines = open(target).read().split("\n")
    old = lines[int(row["line"]) - 1]
    indent = old[: len(old) - len(old.lstrip())]
    lines[int(row["line"]) - 1] = indent + row["new"]
    open(target, "w").write("\n".join(lines))


def stale(row):
    """Why the old text is not on its line, or None."""
    path = os.path.join(ROOT, row["file"])
    if not os.path.exists(path):
        return "file is gone"
    lines = open(path).read().split("\n")
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return None
    moved = [str(i) for i, text in enumerate(lines, 1) if text.strip() == row["old"]]
    return f"old text is on line {', '.join(moved)}" if moved else "old text is gone"


def rtl_files(tree, flist="rtl/gdt_cluster.f"):
    """Source files and include folders of a file list, as absolute paths."""
    files, includes = [], []
    for word in open(os.path.join(tree, flist)).read().split():
        if word.startswith("+incdir+"):
            includes.append(os.path.join(tree, word[len("+incdir+"):]))
        elif word.endswith(".f"):
            more_files, more_includes = rtl_files(tree, word)
            files += more_files
            includes += more_includes
        elif word != "-f":
            files.append(os.path.join(tree, word))
    return files, includes


def prove(clean, tree, row, work):
    """Equivalence of the mutated module with its original, by eqy."""
    module = os.path.basename(row["file"])[:-3]
    sections = []
    for name, root in (("gold", clean), ("gate", tree)):
        files, includes = rtl_files(root)
        read = " ".join(["read_slang"] + [f"-I {folder}" for folder in includes] + files)
        sections.append(f"[{name}]\n{read} --top {module}\nprep -top {module}\n")
    sections.append("[strategy simple]\nuse sat\ndepth 10\n")
    config = os.path.join(work, f"row{row['id']}.eqy")
    open(config, "w").write("\n".join(sections))
    with open(os.path.join(work, f"row{row['id']}_eqy.log"), "w") as out:
        result = subprocess.run(env_command("EQUIV_CMD") + ["-f", "-d", config[:-4] + "_eqy", config],
                                cwd=work, stdout=out, stderr=subprocess.STDOUT)
    return result.returncode == 0


def builds(tree, check, log):
    with open(log, "w") as out:
        result = subprocess.run(check, cwd=tree, stdout=out, stderr=subprocess.STDOUT)
    return result.returncode == 0


def run_test(tree, test, log, limit):
    """pass, fail or timeout, and the seconds taken."""
    start = time.time()
    result = subprocess.run([RUN_TESTS, "--one", test, "--tree", tree, "--log", log],
                            env=dict(os.environ, TEST_TIMEOUT=f"{limit:.0f}"),
                            stdout=subprocess.DEVNULL, stdin=subprocess.DEVNULL)
    outcome = {0: "pass", 2: "timeout"}.get(result.returncode, "fail")
    return outcome, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", help="rows of these units only (space-separated)")
    parser.add_argument("--record", action="store_true",
                        help="write killed or survived into the status column")
    parser.add_argument("--relocate", action="store_true",
                        help="move each row whose old text now stands once on another line")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    if args.relocate:
        header, rows = read_table()
        for row in rows:
            if stale(row):
                lines = open(os.path.join(ROOT, row["file"])).read().split("\n")
                found = [i for i, text in enumerate(lines, 1) if text.strip() == row["old"]]
                if len(found) == 1:
                    print(f"row {row['id']}: line {row['line']} -> {found[0]}")
                    row["line"] = str(found[0])
                else:
                    print(f"row {row['id']}: stale, {stale(row)}")
        write_table(header, rows)
        return

    env_command("SIM_CMD")
    check = env_command("BUILD_CHECK") + ["-f", "rtl/gdt_cluster.f", "--top", "gdt_cluster"]
    work = os.path.join(os.path.realpath(os.environ.get("BUILD_DIR") or os.path.join(ROOT, "build")),
                        "mutants")
    os.makedirs(work, exist_ok=True)

    header, rows = read_table()
    tests = test_names()
    units = set(args.units.split()) if args.units else None
    selected = [row for row in rows
                if (not args.ids or row["id"] in args.ids)
                and (units is None or row["unit"] in units)]
    if not selected:
        sys.exit("mutants: no row selected")

    failures = []
    waived = [row["id"] for row in rows if row["status"] == "waived"]
    if len(waived) > MAX_WAIVED:
        failures.append(f"{len(waived)} rows waived, at most {MAX_WAIVED} may be")
    for row in rows:
        if row["status"] in ("equivalent", "waived") and not row["reason"].strip():
            failures.append(f"row {row['id']}: {row['status']} without a reason")

    # rows that can run
    runnable = []
    for row in selected:
        why = stale(row)
        if why:
            failures.append(f"row {row['id']}: stale, {why}")
            print(f"{row['id']:>3} {row['unit']:<10} stale ({why})")
        elif row["test"] not in tests:
            failures.append(f"row {row['id']}: test {row['test']} is not in any tests.list")
            print(f"{row['id']:>3} {row['unit']:<10} unknown test {row['test']}")
        else:
            runnable.append(row)

    # each named test must build and pass on the unchanged RTL
    clean = os.path.join(work, "clean")
    make_tree(clean)
    if not builds(clean, check, os.path.join(work, "clean_build.log")):
        failures.append("the unchanged RTL does not build; see clean_build.log")
        runnable = []
    names = sorted({row["test"] for row in runnable})
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(JOBS) as pool:
        jobs = {name: pool.submit(run_test, clean, name, os.path.join(work, f"clean_{name}.log"),
                                  BASELINE_LIMIT)
                for name in names}
        for name, job in jobs.items():
            baseline[name] = job.result()
    for name, (result, _) in baseline.items():
        if result != "pass":
            failures.append(f"test {name} fails on the unchanged RTL")
            print(f"    baseline {name}: {result}")
    runnable = [row for row in runnable if baseline[row["test"]][0] == "pass"]

    def run_row(row):
        tree = os.path.join(work, f"row{row['id']}")
        make_tree(tree, row)
        if not builds(tree, check, os.path.join(work, f"row{row['id']}_build.log")):
            return "no-build"
        limit = 30 + 4 * baseline[row["test"]][1]
        result, _ = run_test(tree, row["test"], os.path.join(work, f"row{row['id']}.log"), limit)
        outcome = {"pass": "survived", "fail": "killed", "timeout": "timeout"}[result]
        if outcome == "survived" and row["status"] == "equivalent" and not prove(clean, tree, row, work):
            outcome = "not-proved"
        shutil.rmtree(tree, ignore_errors=True)
        return outcome

    with concurrent.futures.ThreadPoolExecutor(JOBS) as pool:
        outcomes = list(zip(runnable, pool.map(run_row, runnable)))

    killed = 0
    for row, outcome in sorted(outcomes, key=lambda item: int(item[0]["id"])):
        note = ""
        if outcome == "killed":
            killed += 1
            if row["status"] in ("equivalent", "waived"):
                failures.append(f"row {row['id']}: marked {row['status']} but killed")
        elif outcome == "survived":
            if row["status"] in ("equivalent", "waived"):
                note = f" ({row['status']}: {row['reason']})"
            else:
                failures.append(f"row {row['id']}: survived {row['test']}")
        else:
            failures.append(f"row {row['id']}: {outcome}")
        print(f"{row['id']:>3} {row['unit']:<10} {row['kind']:<8} {outcome:<10} {row['test']}{note}")
        if args.record and outcome in ("killed", "survived") and \
                row["status"] not in ("equivalent", "waived"):
            row["status"] = outcome
    if args.record:
        write_table(header, rows)

    print(f"mutants: {killed} of {len(outcomes)} killed, {len(failures)} problems")
    for failure in failures:
        print(f"  {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
