#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and decide each by its test or proof."""
import argparse
import concurrent.futures
import csv
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading

UNITS = ["parser", "hash", "filter", "verdict", "host", "tx", "ctrl"]
TABLE = "dv/mutants/mutants.tsv"
KNOWN = "dv/known_issues.txt"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
PROOF = "dv/mutants/proof"
WAIVERS = "dv/mutants/waivers.txt"
MAX_WAIVERS = 2

# wall clock in seconds of one test run or proof job, and of one build
LIMIT = 1800
BUILD_LIMIT = 3600

# fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("&&", "||"),
    ("||", "&&"),
    ("==", "!="),
    ("!=", "=="),
    (">=", "<"),
    (" > ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|&&|\|\||==|!=|\?")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|a_\w+\s*:|localparam|parameter|import|"
                  r"logic|typedef|module|endmodule|input|output|function|return)")
# assertion bodies and elaboration-time checks are not logic
NOT_LOGIC = re.compile(r"property|\|->|\|=>|\$error|\$fatal|\$display|_check\b|disable iff")
DEFAULT_TEST = {
    "parser": "top_cases",
    "hash": "top_handshakes",
    "filter": "filter_random_mix_small",
    "verdict": "top_pending",
    "host": "formal_sim",
    "tx": "top_synflood_backpressure",
    "ctrl": "top_epoch",
}


def mutate(text):
    for old, new in OPERATORS:
        if old == "!" and not re.search(r"!(?!=)", text):
            continue
        if old != "!" and old not in text:
            continue
        if old == "!":
            index = re.search(r"!(?!=)", text).start()
            return old, text[:index] + text[index + 1:]
        return old, text.replace(old, new, 1)
    return None, None


def candidates(unit):
    rows = []
    folder = os.path.join("rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join(folder, name)
        with open(path) as handle:
            lines = handle.read().split("\n")
        in_assertion = False
        for number, text in enumerate(lines, 1):
            body = text.split("//", 1)[0].rstrip()
            # whole assertion statements are skipped, not only their first line
            if re.search(r"\bassert\b|\bassume\b|\bcover\b", body):
                in_assertion = True
            if in_assertion:
                in_assertion = ";" not in body
                continue
            if not body.strip() or SKIP.match(body) or NOT_LOGIC.search(body) or "unused" in body:
                continue
            operator, mutated = mutate(body)
            if operator is None:
                continue
            kind = "control" if CONTROL.search(body) else "data"
            rows.append((path, number, kind, body.strip(), mutated.strip()))
    return rows


def shuf(items, count, seed):
    if count <= 0 or not items:
        return []
    text = "\n".join("%d" % index for index in range(len(items)))
    os.makedirs("build", exist_ok=True)
    source = os.path.join("build", "mutant_seed_%d" % seed)
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    picked = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                            input=text, capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in picked]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    for number, row in enumerate(rows, 2):
        if None in row or any(not row.get(field) for field in FIELDS) or not row["line"].isdigit():
            sys.exit("FAIL: %s line %d is not a row of %d fields" % (TABLE, number, len(FIELDS)))
    return rows


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1

    # an equal share for every unit, and half of all rows in control logic
    shares = [args.count // len(UNITS) + (1 if i < args.count % len(UNITS) else 0)
              for i in range(len(UNITS))]
    control_left = args.count // 2
    for number, (unit, share) in enumerate(zip(UNITS, shares)):
        pool = [c for c in candidates(unit) if (c[0], str(c[1])) not in taken]
        control = [c for c in pool if c[2] == "control"]
        data = [c for c in pool if c[2] == "data"]
        units_left = len(UNITS) - number
        want_control = min(share, -(-control_left // units_left))
        picked = shuf(control, want_control, args.seed + number)
        picked += shuf(data, share - len(picked), args.seed + 100 + number)
        control_left -= sum(1 for c in picked if c[2] == "control")
        for path, line, kind, old, new in picked:
            rows.append({"id": "M%02d" % next_id, "unit": unit, "kind": kind, "file": path,
                         "line": str(line), "old": old, "new": new, "test": DEFAULT_TEST[unit]})
            next_id += 1
    write_table(rows)
    print("%d rows in %s" % (len(rows), TABLE))


def rows_of(count):
    return "%d row%s" % (count, "" if count == 1 else "s")


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def code_of(text):
    return " ".join(text.split("//", 1)[0].split())


def find_line(fault, lines):
    """Index of the line that holds the fault's old text, followed if it moved, and a note."""
    old = code_of(fault["old"])
    index = int(fault["line"]) - 1
    if index < len(lines) and code_of(lines[index]) == old:
        return index, ""
    found = [n for n, text in enumerate(lines) if code_of(text) == old]
    if len(found) == 1:
        return found[0], "moved to line %d" % (found[0] + 1)
    if found:
        return None, "now on lines " + ", ".join(str(n + 1) for n in found)
    return None, "gone"


def read_lines(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return handle.read().split("\n")


def apply_fault(path, fault):
    """Write the fault into a copied file; returns find_line's note and whether it applied."""
    lines = read_lines(path)
    index, note = find_line(fault, lines)
    if index is None:
        return note, False
    text = lines[index]
    if fault["old"] in text:
        lines[index] = text.replace(fault["old"], fault["new"], 1)
    else:
        lines[index] = text[:len(text) - len(text.lstrip())] + fault["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return note, True


def update(args):
    """Follow each row's line after edits; a row whose text is gone leaves the table."""
    kept, dropped, unplaced = [], [], []
    for row in read_table():
        index, note = find_line(row, read_lines(row["file"]))
        if index is not None:
            if note:
                print("%s %s, was line %s" % (row["id"], note, row["line"]))
                row["line"] = str(index + 1)
            kept.append(row)
        elif note == "gone":
            print("%s dropped: its line is gone from %s" % (row["id"], row["file"]))
            dropped.append(row["id"])
        else:
            # the text is still there, so the row stays and its line is set by hand
            print("%s kept at line %s but its text is %s in %s, set its line by hand" %
                  (row["id"], row["line"], note, row["file"]))
            kept.append(row)
            unplaced.append(row["id"])
    write_table(kept)
    if dropped:
        print("dropped %s: %s" % (rows_of(len(dropped)), " ".join(dropped)))
    else:
        print("no row dropped")
    print("%s in %s" % (rows_of(len(kept)), TABLE))
    return 1 if unplaced else 0


def test_command(name, lists):
    for path in lists:
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line and line.split()[0] == name:
                    return shlex.split(line.split(None, 2)[2])
    return None


# process groups still running, killed if the run is stopped
LIVE = set()
LIVE_LOCK = threading.Lock()


def stop(session):
    """Kill every process left in the session that a command of the run was started in."""
    for _ in range(10):
        members = []
        for name in os.listdir("/proc"):
            try:
                if name.isdigit() and os.getsid(int(name)) == session:
                    members.append(int(name))
            except OSError:
                pass
        if not members:
            return
        for pid in members:
            try:
                os.kill(pid, signal.SIGKILL)
            except OSError:
                pass


def run_limited(command, cwd=None, limit=LIMIT):
    """Run a command in a session of its own; returns code, stdout, stderr, code None on time-out.

    A time-out kills the whole session, not only the process group, because sby starts
    each of its tools in a group of its own."""
    try:
        process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.PIPE, text=True, start_new_session=True)
    except OSError as error:
        return 127, "", "%s: %s\n" % (command[0], error)
    with LIVE_LOCK:
        LIVE.add(process.pid)
    try:
        out, err = process.communicate(timeout=limit)
        code = process.returncode
    except subprocess.TimeoutExpired:
        stop(process.pid)
        out, err = process.communicate()
        code = None
    finally:
        with LIVE_LOCK:
            LIVE.discard(process.pid)
    return code, out, err


def stop_all():
    with LIVE_LOCK:
        for session in LIVE:
            stop(session)


def copy_tree(root):
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    for item in ["rtl", "dv", "sw", "scripts", "formal", "Makefile"]:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(root, item))
        else:
            shutil.copy(item, root)
    os.makedirs(os.path.join(root, "build"))
    os.symlink(os.path.abspath("build/venv"), os.path.join(root, "build", "venv"))


def binary_of(command):
    """The file a test command runs: the script's first argument, or the command itself."""
    return command[1] if command[0].endswith(".sh") else command[0]


def binaries(rows, lists):
    commands = [test_command(row["test"], lists) for row in rows]
    return sorted({binary_of(command) for command in commands if command})


def warm(rows, work, make_jobs, lists):
    """Build every binary the rows need once from an unchanged copy, to fill the compiler cache.

    The copy's rtl stays, as the gold design of the proofs."""
    root = os.path.join(work, "unchanged")
    copy_tree(root)
    for binary in binaries(rows, lists):
        code, _, _ = run_limited(["make", "-C", root, "BUILD=build", "JOBS=%d" % make_jobs, binary],
                                 limit=BUILD_LIMIT)
        if code != 0:
            sys.exit("FAIL: the unchanged copy does not build %s" % binary)
    shutil.rmtree(os.path.join(root, "build"), ignore_errors=True)


def known_failures():
    names = set()
    if os.path.exists(KNOWN):
        with open(KNOWN) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    names.add(line.split()[0])
    return names


def run_test(row, root, args):
    """Build the row's test in its copy and run it; returns the state and the log."""
    if row["test"] == "formal_sim":
        # formal-sim builds and then runs, and no binary means the copy did not build
        code, out, err = run_limited(["make", "-C", root, "BUILD=build", "formal-sim"],
                                     limit=BUILD_LIMIT + args.limit)
        built = os.path.exists(os.path.join(root, "build", "formal", "sim", "wt_formal_tb"))
        if code is None:
            return "time-out", out + err
        if not built:
            return "build error", out + err
        return ("survived" if code == 0 else "killed"), out + err

    command = test_command(row["test"], args.lists)
    if command is None:
        return "no such test", ""
    # a test that fails on the product would kill every fault
    if row["test"] in known_failures():
        return "test is a known failure", ""
    build = ["make", "-C", root, "BUILD=build", "JOBS=%d" % args.jobs, binary_of(command)]
    code, out, err = run_limited(build, limit=BUILD_LIMIT)
    log = out + err
    if code is None:
        return "time-out", log
    if code != 0:
        return "build error", log
    code, out, err = run_limited(command, cwd=root, limit=args.limit)
    log += out + err
    if code is None:
        return "time-out", log
    passed = code == 0 and "\nPASS" in "\n" + out and "\nFAIL" not in "\n" + out
    return ("survived" if passed else "killed"), log


def read_control(path):
    """A proof's control fault, or None unless the file is one line of four fields."""
    lines = [line for line in read_lines(path) if line.strip() and not line.startswith("#")]
    fields = lines[0].split("\t") if len(lines) == 1 else []
    if len(fields) != 4 or not fields[1].strip().isdigit() or not fields[0].startswith("rtl/"):
        return None
    return {"file": fields[0], "line": fields[1].strip(), "old": fields[2].strip(),
            "new": fields[3].strip()}


def proof_folder(folder, gate, work):
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    shutil.copytree(os.path.join(work, "unchanged", "rtl"), os.path.join(folder, "gold"))
    shutil.copytree(gate, os.path.join(folder, "gate"))
    for name in os.listdir(PROOF):
        source = os.path.join(PROOF, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(folder, name))
        else:
            shutil.copy(source, folder)


def proof_job(folder, ident, limit, log_path):
    """Run the row's job, keep its log, remove the folder; returns pass, fail, time-out or error."""
    code, out, err = run_limited(["sby", "-f", ident + ".sby"], cwd=folder, limit=limit)
    job = os.path.join(folder, ident)
    status = " ".join(read_lines(os.path.join(job, "status"))).split()
    traces = [name for _, _, names in os.walk(job) for name in names
              if name.endswith((".vcd", ".yw"))]
    if os.path.exists(os.path.join(job, "logfile.txt")):
        shutil.copy(os.path.join(job, "logfile.txt"), log_path)
    shutil.rmtree(folder, ignore_errors=True)
    if code is None or status[:1] == ["TIMEOUT"]:
        outcome = "time-out"
    elif code == 0 and status[:1] == ["PASS"]:
        outcome = "pass"
    elif code != 0 and status[:1] == ["FAIL"] and traces:
        # a failed assertion with its counterexample trace
        outcome = "fail"
    else:
        outcome = "error"
    return outcome, "sby -f %s.sby in %s: exit %s, status %s\n%s%s" % (
        ident, folder, code, " ".join(status) or "none", out, err)


def run_proof(row, root, args):
    """Decide a row by its equivalence proof, and show with the control fault that it can fail."""
    ident = row["id"]
    files = [os.path.join(PROOF, ident + ".sby"), os.path.join(PROOF, ident + ".control")]
    missing = [path for path in files if not os.path.exists(path)]
    if missing:
        return "proof file missing", "missing: %s\n" % " ".join(missing)
    control = read_control(files[1])
    if control is None:
        return "control unparsed", ""

    folder = os.path.join(root, "proof")
    proof_folder(folder, os.path.join(root, "rtl"), args.work)
    outcome, log = proof_job(folder, ident, args.limit, os.path.join(root, "proof.log"))
    if outcome == "fail":
        return "survived", log
    if outcome != "pass":
        return ("time-out" if outcome == "time-out" else "proof error"), log

    # the control fault goes into a fresh copy of the product, in place of the row's fault
    folder = os.path.join(root, "control")
    proof_folder(folder, os.path.join(args.work, "unchanged", "rtl"), args.work)
    gate = os.path.join(folder, "gate", control["file"][len("rtl/"):])
    note, applied = apply_fault(gate, control)
    log += "control %s:%s %s\n" % (control["file"], control["line"], note or "in place")
    if not applied:
        shutil.rmtree(folder, ignore_errors=True)
        return "control line gone", log
    outcome, control_log = proof_job(folder, ident, args.limit, os.path.join(root, "control.log"))
    log += control_log
    if outcome == "fail":
        return "proved equivalent", log
    if outcome == "time-out":
        return "time-out of the control", log
    return "proof cannot fail", log


def run_row(row, args):
    """Apply the row's fault to its own copy and decide it; returns the state and a note."""
    root = os.path.join(args.work, row["id"])
    copy_tree(root)
    note, applied = apply_fault(os.path.join(root, row["file"]), row)
    if not applied:
        state = "line gone" if note == "gone" else "line unclear"
        log = "its line is %s\n" % note
        note = ""
    elif row["test"] == "proof":
        state, log = run_proof(row, root, args)
    else:
        state, log = run_test(row, root, args)
    with open(os.path.join(root, "mutant.log"), "w") as handle:
        handle.write("%s %s:%s %s\n%s" % (row["id"], row["file"], row["line"], state, log))
    # the decided copy's build is about 250 MB; keep the logs, free the disk
    shutil.rmtree(os.path.join(root, "build"), ignore_errors=True)
    return state, note


def read_waivers(table):
    """Waived rows with their reasons, and the problems of the file itself."""
    waivers, problems = {}, []
    ids = {row["id"] for row in table}
    for line in read_lines(WAIVERS):
        if not line.strip() or line.startswith("#"):
            continue
        ident, _, reason = line.strip().partition(" ")
        if not reason.strip():
            problems.append("%s waiver gives no reason" % ident)
        if ident in waivers:
            problems.append("%s waived twice" % ident)
        if ident not in ids:
            problems.append("%s waiver is stale: no such row in the table" % ident)
        waivers[ident] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        problems.append("%s waived, at most %d allowed" % (rows_of(len(waivers)), MAX_WAIVERS))
    return waivers, problems


def run(args):
    table = read_table()
    unknown = [ident for ident in args.rows or [] if ident not in {row["id"] for row in table}]
    if unknown:
        sys.exit("FAIL: no row %s in %s" % (" ".join(unknown), TABLE))
    rows = [row for row in table if (not args.units or row["unit"] in args.units) and
            (not args.rows or row["id"] in args.rows)]
    if not rows:
        sys.exit("FAIL: no mutant rows to run")
    waivers, problems = read_waivers(table)

    warm(rows, args.work, args.jobs * args.parallel, args.lists)
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel)
    try:
        results = list(pool.map(lambda row: run_row(row, args), rows))
    except BaseException:
        pool.shutdown(wait=False, cancel_futures=True)
        stop_all()
        raise
    pool.shutdown()

    counts = dict.fromkeys(["killed", "proved equivalent", "survived and waived", "survived",
                            "not decided"], 0)
    for row, (state, note) in zip(rows, results):
        waiver = waivers.get(row["id"])
        label = state
        if state in ("killed", "proved equivalent"):
            counts[state] += 1
            if waiver is not None:
                problems.append("%s waiver is stale: the row is %s" % (row["id"], state))
        elif state == "survived" and waiver is not None:
            counts["survived and waived"] += 1
            label += ", waived: " + waiver
        elif state == "survived":
            counts["survived"] += 1
        else:
            counts["not decided"] += 1
            label += ", not decided"
            if waiver is not None:
                label += ", its waiver covers only a survivor"
        if note:
            label += " (%s, run update)" % note
        print("%s %-8s %-7s %s:%s  %s" % (row["id"], row["unit"], row["kind"], row["file"],
                                          row["line"], label), flush=True)
    for problem in problems:
        print(problem)
    if len(rows) < len(table):
        print("only %d of the %d rows of the table were run" % (len(rows), len(table)))
    print("%s: %s" % (rows_of(len(rows)),
                      ", ".join("%d %s" % (count, name) for name, count in counts.items())))
    print("%s waived, at most %d allowed, %d waiver problems" %
          (rows_of(len(waivers)), MAX_WAIVERS, len(problems)))
    failed = counts["survived"] or counts["not decided"] or problems
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=20261220)
    sub.add_parser("update")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--list", dest="lists", action="append", required=True)
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--rows", nargs="*")
    run_parser.add_argument("--work", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--parallel", type=int, default=max(1, os.cpu_count() // 2))
    run_parser.add_argument("--limit", type=int, default=LIMIT)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "update":
        return update(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
