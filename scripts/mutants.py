#!/usr/bin/env python3
"""Draw one-line RTL mutants into the table, and run the table's mutants.

draw: lists the RTL lines that one of the fixed operators can change, draws them
with shuf (half from control files, half from datapath files), picks each line's
operator in a fixed order, and appends the rows to the table. Rows already in the
table are kept, so later draws only add rows.

run: applies each active row to a copy of rtl/, builds and runs the row's test
against the copy, and counts the mutant killed when a run of the test ends
normally with a failed case, an assertion stop or its cycle watchdog. A test may
name the cases that kill the mutant after a colon (mutant-wrap:default_0), which
reach make as CASES. A build error, a wall-clock time-out and a run killed by a
signal are reported as such, never as a kill.
A row with eqy proofs in dv/mutants/equivalence is proved equivalent instead,
and a row in dv/mutants/waivers.txt is reported with its reason.
"""

import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
PROOF_DIR = "dv/mutants/equivalence"
WAIVERS = "dv/mutants/waivers.txt"
HEADER = ["id", "file", "line", "class", "old", "new", "test", "active"]

# Each mutant builds and runs with two jobs, and the pool runs half as many
# mutants as there are cores.
JOBS_PER_RUN = 2

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])<(?![<=])", ">"),
    (r"(?<=[^<>=!])>=", "<"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
    (r"!(?!=)", ""),
    (r"~", ""),
]

# Control files: sequencing, handshakes, arbitration and scheduling.
CONTROL_PATTERNS = [
    "cmb_sequencer", "cmb_seq_", "cmb_tap_ctrl", "cmb_bridge", "cmb_regfile",
    "cmb_scheduler", "cmb_apb_slave", "cmb_tap_access", "cmb_collector", "cmb_repair_ctrl",
    "cmb_fuse_ctrl", "cmb_rom_ctrl", "cmb_chain_ctrl",
]

UNIT_TESTS = {
    "cmb_tap": "mutant-tap",
    "cmb_bridge": "mutant-tap",
    "cmb_seq": "mutant-seq",
    "cmb_sequencer": "mutant-seq",
    "cmb_alg_rom": "mutant-seq",
    "cmb_regfile": "mutant-regfile",
    "cmb_apb": "mutant-regfile",
    "cmb_scheduler": "mutant-scheduler",
    "cmb_fabric": "mutant-fabric",
    "cmb_wrap": "mutant-wrap",
    "cmb_wrapper": "mutant-wrap",
    "cmb_wrap_fifo": "mutant-diag",
    "cmb_collector": "mutant-diag",
    "cmb_log": "mutant-diag",
    "cmb_ra": "mutant-ra",
    "cmb_repair_ctrl": "mutant-repair",
    "cmb_chain": "mutant-chain",
    "cmb_repair_seg": "mutant-chain",
    "cmb_fuse": "mutant-fuse",
    "cmb_rom": "mutant-rom",
    "cmb_misr": "mutant-rom",
}


def unit_test(path):
    base = os.path.basename(path)
    for prefix in sorted(UNIT_TESTS, key=len, reverse=True):
        if base.startswith(prefix):
            return UNIT_TESTS[prefix]
    return "test-top"


def is_candidate(text):
    stripped = text.strip()
    if not stripped or stripped.startswith("//"):
        return False
    if re.match(r"^(module|endmodule|import|input|output|parameter|localparam|typedef|`)", stripped):
        return False
    if "assert" in stripped or "$error" in stripped or "property" in stripped:
        return False
    code = stripped.split("//")[0]
    return any(re.search(pattern, code) for pattern, _ in OPERATORS)


def mutate(text):
    code, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return re.sub(pattern, replacement, code, count=1) + sep + comment
    return None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs. Each row is one planted fault, applied to a copy of\n")
        handle.write("# rtl/ by scripts/mutants.py run, never to the product. Rows are only added.\n")
        writer = csv.DictWriter(handle, fieldnames=HEADER, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def candidates(files):
    found = []
    for path in files:
        with open(path) as handle:
            lines = handle.readlines()
        in_assertions = False
        for number, text in enumerate(lines, start=1):
            if "ifndef SYNTHESIS" in text:
                in_assertions = True
            if in_assertions:
                if "endif" in text:
                    in_assertions = False
                continue
            if is_candidate(text):
                found.append(f"{path}:{number}")
    return found


def shuf(items, count, seed_file):
    if not items or count <= 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={seed_file}"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def command_draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    files = sorted(
        os.path.join(folder, name)
        for folder in ("rtl/core", "rtl/wrap", "rtl/diag", "rtl/repair", "rtl/rom", "rtl/prim")
        if os.path.isdir(folder)
        for name in os.listdir(folder) if name.endswith(".sv"))
    if args.files:
        files = [path for path in files if any(part in path for part in args.files)]
    pool = [item for item in candidates(files) if tuple(item.rsplit(":", 1)) not in taken]
    control = [item for item in pool if any(p in item for p in CONTROL_PATTERNS)]
    datapath = [item for item in pool if item not in control]
    # Half from control files; a unit with only one kind of file fills from the other.
    half = min(args.count // 2, len(control))
    half = max(half, args.count - len(datapath))
    drawn = shuf(control, half, args.seed_file) + shuf(datapath, args.count - half, args.seed_file)
    next_id = len(rows) + 1
    for item in drawn:
        path, number = item.rsplit(":", 1)
        with open(path) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        new = mutate(text)
        if new is None:
            continue
        rows.append({
            "id": f"M{next_id:02d}",
            "file": path,
            "line": number,
            "class": "control" if item in control else "datapath",
            "old": text.strip(),
            "new": new.strip(),
            "test": unit_test(path),
            "active": "yes",
        })
        next_id += 1
    write_table(rows)
    print(f"table holds {len(rows)} rows")


def apply_row(row, root):
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    # The recorded line number locates the row; when edits above it have moved
    # the line, the nearest line with exactly the old text is taken.
    recorded = int(row["line"]) - 1
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda number: abs(number - recorded))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def read_waivers():
    waivers = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, _, reason = line.strip().partition(" ")
                    waivers[ident] = reason.strip()
    return waivers


def proof_files(row):
    return sorted(glob.glob(os.path.join(PROOF_DIR, row["id"] + ".eqy"))
                  + glob.glob(os.path.join(PROOF_DIR, row["id"] + "_*.eqy")))


# Verdict lines of scripts/summarize.sh, one per suite or bench run: a count for a
# clean end, else FAIL and the reason. A suite adds its run time.
VERDICT = re.compile(r"^(\S+): (?:(\d+) passed, (\d+) failed|FAIL, (.*?))(?: \(\d+ s run\))?$", re.M)

# Cycle watchdog messages of the top-level harness, the model tests and the unit
# testbenches, each as printed
WATCHDOGS = re.compile(
    r"^(  WATCHDOG \S+: cycle \d+ passed the limit \d+"
    r"|WATCHDOG .+: \d+ slots, limit \d+"
    r"|WATCHDOG \S+ after \d+ cycles"
    r"|WATCHDOG runner after \d+ cycles"
    r"|WATCHDOG \S+ lane \d+"
    r"|FAIL watchdog in \S*"
    r"|FAIL timeout)$", re.M)


def session_processes(session):
    found = []
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rpartition(")")[2].split()
        except OSError:
            continue
        if fields[0] != "Z" and int(fields[3]) == session:
            found.append(int(entry))
    return found


def end_session(session):
    # The run rules start each bench under timeout, which moves it to a process
    # group of its own, so every process of the session is killed.
    for _ in range(50):
        processes = session_processes(session)
        if not processes:
            return
        for pid in processes:
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        time.sleep(0.1)


SESSIONS = set()


def run_command(command, timeout, env=None):
    """Runs a command in a session of its own, which is ended with it. Returns the
    exit status, None after a time-out, and the output."""
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               errors="replace", env=env, start_new_session=True)
    SESSIONS.add(process.pid)
    try:
        output, _ = process.communicate(timeout=timeout)
        status = process.returncode
    except subprocess.TimeoutExpired:
        status = None
    end_session(process.pid)
    SESSIONS.discard(process.pid)
    if status is None:
        output, _ = process.communicate()
    return status, output


def run_proofs(row, timeout, build_dir):
    """Runs the eqy proofs of a row, if it has any; None when there are none."""
    proofs = proof_files(row)
    if not proofs:
        return None
    # Two sby runs that share the named-pipe jobserver of eqy's make (make 4.4)
    # can both wait on it for many minutes. With the pipe style the jobserver
    # does not reach sby, which then runs its engines one after the other.
    env = dict(os.environ, MAKEFLAGS="--jobserver-style=pipe")
    for proof in proofs:
        stem = os.path.splitext(os.path.basename(proof))[0]
        status, output = run_command(
            ["eqy", "-f", "-j", str(JOBS_PER_RUN), "-d", os.path.join(build_dir, "eqy", stem), proof], timeout, env)
        if status != 0 or "DONE (PASS" not in output:
            return False
    return True


def run_one(row, timeout, build_dir):
    proved = run_proofs(row, timeout, build_dir)
    waiver = read_waivers().get(row["id"])
    if proved is not None:
        if not proved:
            return "broken", f"FAIL mutant_{row['id']} equivalence proof did not pass"
        if waiver:
            return "waived", f"PASS mutant_{row['id']} waived ({waiver}), qualified eqy proof passes"
        return "proved", f"PASS mutant_{row['id']} proved equivalent by eqy"
    work = os.path.join(build_dir, "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv", "scripts", "include"):
        if os.path.isdir(folder):
            shutil.copytree(folder, os.path.join(work, folder))
    shutil.copy("Makefile", work)
    if not apply_row(row, work):
        return "missing", f"FAIL mutant_{row['id']} not applied, {row['file']}:{row['line']} changed"
    # The copy compiles through the main tree's compiler cache,
    # and the top-level test programs stop at their first failing case.
    env = dict(os.environ, CCACHE_DIR=os.environ.get("CCACHE_DIR", os.path.abspath("build/ccache")),
               CCACHE_BASEDIR=os.getcwd(), CMB_FIRST_FAIL="1")
    target, _, cases = row["test"].partition(":")
    command = ["make", "--no-print-directory", "-j", str(JOBS_PER_RUN), "-C", work, f"JOBS={JOBS_PER_RUN}", target]
    if cases:
        command.append("CASES=" + cases.replace(",", " "))
    status, output = run_command(command, timeout, env)
    if status is None:
        return "broken", f"FAIL mutant_{row['id']} wall-clock time-out, not a kill"
    # A top-level suite keeps its build log and its run in its own output file,
    # and a unit testbench keeps each run in a log of its unit folder.
    verdicts = output
    for log in sorted(glob.glob(os.path.join(work, "build", "test", "*.out"))
                      + glob.glob(os.path.join(work, "build", "unit", "*", "*.log"))):
        with open(log, errors="replace") as handle:
            text = handle.read()
        if log.endswith(".out"):
            output += text
        if WATCHDOGS.search(text) and not re.search(r"^(exit status \d+ \(signal|wall-clock time-out)", text, re.M):
            verdicts += f"\n{os.path.splitext(os.path.basename(log))[0]}: FAIL, watchdog\n"
    # Only the log is kept, because every copy builds its own models
    for entry in os.listdir(work):
        path = os.path.join(work, entry)
        if os.path.isdir(path):
            shutil.rmtree(path, ignore_errors=True)
        else:
            os.remove(path)
    with open(os.path.join(work, "run.out"), "w") as handle:
        handle.write(output)
    if re.search(r"^BUILD FAILED", output, re.M):
        return "broken", f"FAIL mutant_{row['id']} build error, not a kill"
    return classify(row, verdicts)


def classify(row, output):
    """A run that ends normally with a failed case, an assertion stop of its
    testbench or the testbench's watchdog kills the mutant. Any other end that is
    not clean, such as a crash, a signal from outside or a time-out, leaves it
    not run unless another run killed it."""
    killers = []
    not_run = []
    clean = 0
    for name, _, failed, reason in VERDICT.findall(output):
        if reason in ("assertion stop", "watchdog"):
            killers.append(f"{name} {reason}")
        elif reason:
            not_run.append(f"{name} {reason}")
        elif int(failed):
            killers.append(name)
        else:
            clean += 1
    if killers:
        return "killed", f"PASS mutant_{row['id']} killed by {row['test']} ({', '.join(killers)})"
    if not_run:
        return "broken", f"FAIL mutant_{row['id']} not a kill: {'; '.join(not_run)}"
    if clean:
        return "survived", f"FAIL mutant_{row['id']} survived {row['test']}: {row['file']}:{row['line']}"
    return "broken", f"FAIL mutant_{row['id']} test printed no count line"


def command_run(args):
    rows = [row for row in read_table() if row["active"] == "yes"]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print("no mutant rows to run")
        print("0 passed, 1 failed")
        return 1
    counts = {"killed": 0, "proved": 0, "waived": 0, "survived": 0, "broken": 0, "missing": 0}

    # A stopped run ends the sessions of the rows in progress
    def stop(number, _frame):
        for session in list(SESSIONS):
            end_session(session)
        print(f"stopped by {signal.Signals(number).name}", flush=True)
        os._exit(1)

    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    def timed(row):
        start = time.monotonic()
        outcome, message = run_one(row, args.timeout, args.build_dir)
        return outcome, f"{message} ({time.monotonic() - start:.0f} s)"

    # The proofs take longest and start first, so that short runs fill the end
    # of the pool. Results are printed in table order.
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {row["id"]: pool.submit(timed, row)
                   for row in sorted(rows, key=lambda row: not proof_files(row))}
        for row in rows:
            outcome, message = futures[row["id"]].result()
            counts[outcome] += 1
            print(message, flush=True)
    not_run = counts["broken"] + counts["missing"]
    resolved = counts["killed"] + counts["proved"] + counts["waived"]
    print(f"mutants: {counts['killed']} killed, {counts['proved']} proved equivalent, "
          f"{counts['waived']} waived, {counts['survived']} survived, {not_run} not run")
    print(f"{resolved} passed, {counts['survived'] + not_run} failed")
    return 0 if counts["survived"] + not_run == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw = sub.add_parser("draw")
    draw.add_argument("--count", type=int, default=30)
    draw.add_argument("--seed-file", default="dv/mutants/seed.txt")
    draw.add_argument("--files", nargs="*")
    run = sub.add_parser("run")
    run.add_argument("--only", nargs="*")
    run.add_argument("--timeout", type=int, default=1800)
    run.add_argument("--build-dir", default="build")
    run.add_argument("--jobs", type=int, default=max(1, len(os.sched_getaffinity(0)) // JOBS_PER_RUN))
    args = parser.parse_args()
    if args.command == "draw":
        command_draw(args)
        return 0
    return command_run(args)


if __name__ == "__main__":
    sys.exit(main())
