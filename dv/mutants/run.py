#!/usr/bin/env python3
# ============================================================================
# run.py
# Applies each mutant to a copy of the RTL and runs its test
# ============================================================================

import argparse
import concurrent.futures
import filecmp
import glob
import os
import re
import shutil
import subprocess
import sys
import threading
import time

# ----------------------------------------------------------------------------
# Benches
# ----------------------------------------------------------------------------
# A test is named by the label that make test records for it. A unit
# testbench mutant is built by the Makefile's mutant-build inside a copy of
# the RTL, on a copy of the unchanged build of make test, and its binary runs
# there with the arguments that make test gives it. A top-level mutant runs
# its test in the simulator by the Makefile's mutant-sim, which compiles the
# copy and runs it in one step.
UNIT = re.compile(r"^unit/(dfe|slip16|slip4|mlse16|mlse128|adapt16|adapt128|hist16|hist128|"
                  r"counters)(?::(\d+))?$")
TOP = re.compile(r"^tb(16|128)/(\w+):(\d+)$")
PROOF = re.compile(r"^(eqy|sby)/(\w+)$")
PROOF_KINDS = ("eqy", "sby")

UNIT_BINARY = {
    "dfe": ("unit_dfe/Vtb_dfe", "PASS tb_dfe"),
    "slip": ("unit_slip{size}/Vtb_slip", "PASS tb_slip"),
    "mlse": ("unit_mlse{size}/Vtb_mlse", "PASS tb_mlse"),
    "adapt": ("unit_adapt{size}/Vtb_adapt", "PASS tb_adapt"),
    "hist": ("unit_hist{size}/Vtb_hist", "PASS tb_hist"),
    "counters": ("unit_counters/Vtb_counters", "PASS tb_counters"),
}

# A kill needs a failed check in the log: a testbench verdict, or Verilator's
# report of a failed assertion, $error or $fatal.
FAILURE = re.compile(r"TEST FAILED|^FAIL tb_|%Error:|%Fatal:", re.MULTILINE)
NOT_A_CHECK = re.compile(r"didn't converge|Segmentation fault|internal error", re.IGNORECASE)

# A compile line of the generated makefile, with or without the compiler cache
COMPILE = re.compile(r"^(?:\S*ccache )?\S*c\+\+ .* -c ", re.MULTILINE)

# Lines either side of the table's line number in which the old text is sought
WINDOW = 3

# Set by --benches, --build-target, --sim-target and --proofs for a table of
# other benches. Each bench row is a label pattern with named groups, and the
# bench, binary, pass line and arguments that the groups fill in. A row
# without a binary runs in the simulator, by the make target of --sim-target
# with the row's arguments.
BENCHES = []
BUILD_TARGET = "mutant-build"
SIM_TARGET = "mutant-sim"
PROOFS = os.path.join("dv", "mutants", "eqy")


class Slots:
    """Counts the mutants in progress, so that the last few share the spare jobs."""

    def __init__(self, jobs):
        self.jobs = jobs
        self.active = 0
        self.lock = threading.Lock()

    def enter(self):
        with self.lock:
            self.active += 1

    def leave(self):
        with self.lock:
            self.active -= 1

    def threads(self):
        with self.lock:
            return max(1, self.jobs // max(1, self.active))


class Test:

    # The simulator's report of a failed check, set from the command line
    sim_failure = None

    def __init__(self, label):
        self.label = label
        match = PROOF.match(label)
        if match:
            self.bench, name = match.groups()
            self.binary = ""
            self.proof = os.path.join(PROOFS, f"{name}.{self.bench}")
            return
        for pattern, bench, binary, pass_line, arguments in BENCHES:
            match = pattern.match(label)
            if match:
                fields = match.groupdict()
                self.bench = bench.format(**fields)
                self.binary = binary.format(**fields)
                self.pass_line = pass_line.format(**fields)
                self.arguments = arguments.format(**fields).split()
                return
        if BENCHES:
            raise ValueError(f"unknown test label {label}")
        match = TOP.match(label)
        if match:
            size, name, seed = match.groups()
            self.bench = f"tb{size}"
            self.binary = ""
            self.arguments = [f"SIZE={size}", f"TEST={name}", f"SEED={seed}"]
            self.pass_line = f"TEST PASSED {name} {seed}"
            return
        match = UNIT.match(label)
        if not match:
            raise ValueError(f"unknown test label {label}")
        self.bench, seed = match.groups()
        family = re.sub(r"\d+$", "", self.bench)
        binary, self.pass_line = UNIT_BINARY[family]
        self.binary = binary.format(size=self.bench[len(family):])
        if family == "dfe":
            self.arguments = ["+verilator+seed+1", "+verilator+rand+reset+2"]
        elif seed is None:
            raise ValueError(f"{label}: a seed is needed")
        else:
            self.arguments = [f"+seed={seed}", f"+verilator+seed+{seed}",
                              "+verilator+rand+reset+2"]


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
# The result column holds the verdict of the last run, written by --record.
# A waiver holds its reason, and a note says how a fault was changed to build.
COLUMNS = [
    "id", "unit", "pool", "file", "line", "test", "old text", "new text (planted fault)", "result",
    "waiver", "note"
]


class Mutant:

    def __init__(self, fields):
        (self.number, self.unit, self.pool, self.path, line, label, self.old, self.new,
         self.recorded, self.waiver, self.note) = fields
        self.line = int(line)
        self.test = Test(label)
        self.result = "not run"
        self.detail = ""
        self.seconds = 0.0
        self.compiled = 0


def read_table(path):
    with open(path, encoding="utf-8") as table:
        lines = [line.rstrip("\n") for line in table]
    if lines[0].split("\t") != COLUMNS:
        sys.exit(f"error: {path}: the header is not {', '.join(COLUMNS)}")
    mutants = []
    for number, text in enumerate(lines[1:], start=2):
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"error: {path} row {number}: {len(fields)} fields")
        mutants.append(Mutant(fields))
    return mutants


def record_results(path, verdicts):
    """Writes the verdict of each mutant that was run into the table's result column."""
    with open(path, encoding="utf-8") as table:
        rows = [line.rstrip("\n").split("\t") for line in table]
    column = COLUMNS.index("result")
    for row in rows[1:]:
        if row[0] in verdicts:
            row[column] = verdicts[row[0]]
    with open(path, "w", encoding="utf-8") as table:
        table.write("".join("\t".join(row) + "\n" for row in rows))


# ----------------------------------------------------------------------------
# Copy and fault
# ----------------------------------------------------------------------------
LINKED = ("Makefile", "dv", "include", "syn", "tools")


def make_copy(root, folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(folder, "rtl"))
    for name in LINKED:
        os.symlink(os.path.join(root, name), os.path.join(folder, name))


def apply_fault(folder, mutant):
    """Replaces the one line near the table's line number that holds the old text."""
    if mutant.new == mutant.old:
        raise RuntimeError("the new text equals the old text")
    path = os.path.join(folder, mutant.path)
    with open(path, encoding="utf-8") as source:
        lines = source.read().split("\n")
    low = max(0, mutant.line - 1 - WINDOW)
    high = min(len(lines), mutant.line + WINDOW)
    found = [index for index in range(low, high) if lines[index].strip() == mutant.old]
    # A line repeated nearby, such as a reset value, is taken at its own number
    if len(found) > 1 and mutant.line - 1 in found:
        found = [mutant.line - 1]
    if len(found) != 1:
        raise RuntimeError(f"the old text is found {len(found)} times within {WINDOW} lines of "
                           f"{mutant.path}:{mutant.line}")
    index = found[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + mutant.new
    with open(path, "w", encoding="utf-8") as source:
        source.write("\n".join(lines))
    return index + 1


# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------
def call(command, log, timeout, folder=None):
    """Runs a command into a log and returns its exit status, or None on a time-out."""
    with open(log, "a", encoding="utf-8") as output:
        try:
            return subprocess.run(command, cwd=folder, stdout=output, stderr=subprocess.STDOUT,
                                  timeout=timeout, check=False).returncode
        except subprocess.TimeoutExpired:
            return None


def mutant_build(folder, bench, stage, model_dir, log, timeout, threads=1):
    command = ["make", "--no-print-directory", "-C", folder, BUILD_TARGET, f"BENCH={bench}",
               f"MUTANT_STAGE={stage}", f"MODEL_DIR={model_dir}", f"JOBS={threads}"]
    status = call(command, log, timeout)
    if status is None:
        return f"build time-out after {timeout} s, see {log}"
    if status != 0:
        return f"build failed, see {log}"
    return None


def build_mutant(folder, builds, mutant, model_dir, timeout, threads):
    """Builds the bench of a mutant on top of a copy of the unchanged build.

    Verilator rewrites every output file, so each file whose text equals the
    unchanged build's gets that build's time back, and make then recompiles
    only the files that the fault changed.
    """
    objects = os.path.join(folder, "build", os.path.dirname(mutant.test.binary))
    reference = os.path.join(builds, os.path.dirname(mutant.test.binary))
    shutil.copytree(reference, objects, symlinks=True)
    os.remove(os.path.join(folder, "build", mutant.test.binary))
    log = os.path.join(folder, "build.log")
    error = mutant_build(folder, mutant.test.bench, "verilate", model_dir, log, timeout)
    if error:
        return error

    headers_changed = False
    for path in glob.glob(os.path.join(objects, "*")):
        name = os.path.basename(path)
        original = os.path.join(reference, name)
        if name.endswith((".o", ".a", ".d", ".gch")) or not os.path.isfile(original):
            continue
        if filecmp.cmp(path, original, shallow=False):
            stat = os.stat(original)
            os.utime(path, ns=(stat.st_atime_ns, stat.st_mtime_ns))
        elif name.endswith(".h"):
            headers_changed = True
    if headers_changed:
        for path in glob.glob(os.path.join(objects, "*.gch")):
            os.remove(path)

    error = mutant_build(folder, mutant.test.bench, "compile", model_dir, log, timeout, threads)
    if error:
        return error
    with open(log, encoding="utf-8", errors="replace") as output:
        mutant.compiled = len(COMPILE.findall(output.read()))
    return None


def run_test(builds, folder, test, timeout):
    """Runs the test in folder, on the binary of builds/ or in the simulator,
    and returns pass, fail or the reason that the run is neither."""
    log = os.path.join(folder, "test_" + re.sub(r"[/:]", "_", test.label) + ".log")
    if os.path.exists(log):
        os.remove(log)
    if test.binary:
        binary = os.path.join(builds, test.binary)
        if not os.path.isfile(binary):
            return f"no binary {binary}"
        command = [binary] + test.arguments
        failure = FAILURE
    else:
        command = ["make", "--no-print-directory", "-s", "-C", folder, SIM_TARGET]
        command += test.arguments
        failure = test.sim_failure
    status = call(command, log, timeout, folder)
    if status is None:
        return f"time-out after {timeout} s, see {log}"
    with open(log, encoding="utf-8", errors="replace") as output:
        text = output.read()
    passed = any(line.startswith(test.pass_line) for line in text.split("\n"))
    if status == 0 and passed:
        return "pass"
    # The counters testbench reports its failure and still exits 0
    if (status != 0 or not passed) and failure.search(text) and not NOT_A_CHECK.search(text):
        return "fail"
    return f"exit {status} without a failed check, see {log}"


def proof_tasks(proof, folder):
    """Lists the tasks of a SymbiYosys proof, which is empty for a proof without any."""
    listing = subprocess.run(["sby", "--dumptasks", proof], cwd=folder, capture_output=True,
                             text=True, check=False)
    if listing.returncode != 0:
        raise RuntimeError(f"the tasks of {proof} cannot be listed")
    return listing.stdout.split()


def run_proof(root, folder, test, timeout):
    """Proves the copy equal to the unchanged RTL, which the proof reads from gold/.

    An eqy proof compares the two designs by eqy. A SymbiYosys proof reads
    both into a miter of its own and runs from the copy folder, because its
    file list names gold/, rtl/ and dv/ there. Each of its tasks is a call of
    its own, because sby -j 1 was seen to wait for ever to start the next
    task after a task whose base case had failed.
    """
    os.symlink(os.path.join(root, "rtl"), os.path.join(folder, "gold"))
    log = os.path.join(folder, "proof.log")
    proof = os.path.join(root, test.proof)
    if test.bench == "sby":
        command = ["sby", "-f", "-j", "1", "--prefix", "proof", proof]
        commands = [command + [task] for task in proof_tasks(proof, folder)] or [command]
    else:
        commands = [["eqy", "-f", "-j", "1", "-d", "proof", proof]]
    deadline = time.monotonic() + timeout
    for command in commands:
        status = call(command, log, max(1, round(deadline - time.monotonic())), folder)
        if status is None:
            return f"proof time-out after {timeout} s, see {log}"
        if status != 0:
            break
    # Every task of a proof, its cover included, must pass
    with open(log, encoding="utf-8", errors="replace") as output:
        verdicts = re.findall(r"DONE \((\w+), rc=(\d+)\)", output.read())
    proved = (len(verdicts) >= len(commands)
              and all(verdict == ("PASS", "0") for verdict in verdicts))
    if status == 0 and proved:
        return "equivalent"
    return f"not proved (exit {status}), see {log}"


def run_base_test(root, builds, folder, test, timeout):
    if test.binary:
        os.makedirs(folder, exist_ok=True)
    else:
        make_copy(root, folder)
    return test.label, run_test(builds, folder, test, timeout)


def run_mutant(root, directory, builds, mutant, model_dir, arguments, slots):
    slots.enter()
    try:
        return fault_and_run(root, directory, builds, mutant, model_dir, arguments, slots)
    finally:
        slots.leave()


def fault_and_run(root, directory, builds, mutant, model_dir, arguments, slots):
    start = time.monotonic()
    folder = os.path.join(directory, mutant.number)
    try:
        make_copy(root, folder)
        line = apply_fault(folder, mutant)
        if line != mutant.line:
            mutant.detail = f"found at line {line}"
        if mutant.test.bench in PROOF_KINDS:
            verdict = run_proof(root, folder, mutant.test, arguments.build_timeout)
            mutant.result = verdict if verdict == "equivalent" else "error"
            mutant.detail = "" if verdict == "equivalent" else verdict
            mutant.seconds = time.monotonic() - start
            return mutant
        error = None
        if mutant.test.binary:
            error = build_mutant(folder, builds, mutant, model_dir, arguments.build_timeout,
                                 slots.threads())
        if error:
            mutant.result = "error"
            mutant.detail = error
        else:
            verdict = run_test(os.path.join(folder, "build"), folder, mutant.test,
                               arguments.run_timeout)
            if verdict == "fail":
                mutant.result = "killed"
            elif verdict == "pass":
                mutant.result = "survived"
            else:
                mutant.result = "error"
                mutant.detail = verdict
    except (OSError, RuntimeError) as problem:
        mutant.result = "error"
        mutant.detail = str(problem)
    mutant.seconds = time.monotonic() - start
    if mutant.result == "killed" and not arguments.keep:
        shutil.rmtree(os.path.join(folder, "build"), ignore_errors=True)
    return mutant


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    global BUILD_TARGET, SIM_TARGET, PROOFS
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--builds", required=True, help="the build folder of make test")
    parser.add_argument("--reuse", default="",
                        help="comma-separated unit benches whose builds of make test are reused")
    parser.add_argument("--sim-failure", required=True,
                        help="pattern of the simulator's report of a failed check")
    parser.add_argument("--model-dir", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--run-timeout", type=int, default=600)
    parser.add_argument("--keep", action="store_true", help="keep the builds of killed mutants")
    parser.add_argument("--record", action="store_true",
                        help="write the verdicts into the table's result column")
    parser.add_argument("--benches", help="table of test label patterns and their benches")
    parser.add_argument("--build-target", default="mutant-build",
                        help="make target that builds a bench inside a copy")
    parser.add_argument("--sim-target", default="mutant-sim",
                        help="make target that runs a simulator test inside a copy")
    parser.add_argument("--proofs", default=os.path.join("dv", "mutants", "eqy"),
                        help="folder of the equivalence proofs")
    arguments = parser.parse_args()

    BUILD_TARGET, SIM_TARGET, PROOFS = (arguments.build_target, arguments.sim_target,
                                        arguments.proofs)
    if arguments.benches:
        with open(arguments.benches, encoding="utf-8") as table:
            rows = [line.rstrip("\n").split("\t") for line in table
                    if line.strip() and not line.startswith("#")]
        BENCHES.extend((re.compile(row[0]), *row[1:5]) for row in rows[1:] if len(row) == 5)
        if len(BENCHES) != len(rows) - 1:
            sys.exit(f"error: {arguments.benches}: every row needs five fields")

    root = os.getcwd()
    arguments.builds = os.path.abspath(arguments.builds)
    # A unit testbench in the simulator reports its failure as in Verilator
    Test.sim_failure = re.compile(r"TEST FAILED|^FAIL tb_|" + arguments.sim_failure, re.MULTILINE)
    directory = os.path.abspath(arguments.dir)
    os.makedirs(directory, exist_ok=True)
    mutants = read_table(arguments.table)
    waivers = [mutant for mutant in mutants if mutant.waiver]
    if len(waivers) > 2:
        sys.exit(f"error: {len(waivers)} waivers in the table, at most two are allowed")
    if arguments.only:
        wanted = set(arguments.only.split(","))
        mutants = [mutant for mutant in mutants if mutant.number in wanted]
    if not mutants:
        sys.exit("error: no mutants to run")

    benches = {}
    for mutant in mutants:
        if mutant.test.bench in PROOF_KINDS:
            continue
        benches.setdefault(mutant.test.bench, {}).setdefault(mutant.test.label, mutant.test)

    # Every unit testbench of a mutant must have its build of make test
    for bench in benches:
        test = next(iter(benches[bench].values()))
        if test.binary and bench not in set(arguments.reuse.split(",")):
            sys.exit(f"error: no build of make test is named for {bench}")

    # The longest jobs start first, so that none of them is left to run alone
    # at the end: the proofs, then the mutants of the units, the largest build
    # first. The unchanged tests and the simulator runs fill the slots behind
    # them. A mutant's verdict waits for its unchanged test either way.
    def build_size(test):
        folder = os.path.join(arguments.builds, os.path.dirname(test.binary))
        return sum(os.path.getsize(path) for path in glob.glob(os.path.join(folder, "*.cpp")))

    proofs = [mutant for mutant in mutants if mutant.test.bench in PROOF_KINDS]
    units = [mutant for mutant in mutants if mutant.test.binary]
    units.sort(key=lambda item: build_size(item.test), reverse=True)
    runs = [mutant for mutant in mutants if mutant not in proofs and mutant not in units]

    slots = Slots(arguments.jobs)
    start = time.monotonic()
    base_results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        pending = {}

        def submit_mutants(group):
            for mutant in group:
                job = pool.submit(run_mutant, root, directory, arguments.builds, mutant,
                                  arguments.model_dir, arguments, slots)
                pending[job] = "mutant"

        submit_mutants(proofs + units)
        for bench in benches:
            for test in benches[bench].values():
                folder = os.path.join(directory, "base", re.sub(r"[/:]", "_", test.label))
                job = pool.submit(run_base_test, root, arguments.builds, folder, test,
                                  arguments.run_timeout)
                pending[job] = "base test"
        submit_mutants(runs)
        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                if pending.pop(job) == "base test":
                    label, verdict = job.result()
                    base_results[label] = verdict
                    print(f"  unchanged {label:35} {verdict}", flush=True)
                else:
                    mutant = job.result()
                    print(f"  mutant {mutant.number:>3} {mutant.test.label:38} "
                          f"{mutant.result:9} {mutant.seconds:5.0f} s  "
                          f"{mutant.compiled:2} files compiled  {mutant.detail}", flush=True)
    elapsed = time.monotonic() - start

    # Verdict
    killed = 0
    proved = 0
    waived = 0
    failures = 0
    verdicts = {}
    results = os.path.join(directory, "results.tsv")
    with open(results, "w", encoding="utf-8") as output:
        output.write("id\tfile\tline\ttest\tresult\tseconds\tdetail\n")
        for mutant in sorted(mutants, key=lambda item: int(item.number)):
            verdict = mutant.result
            base = base_results.get(mutant.test.label)
            if mutant.test.bench not in PROOF_KINDS and base != "pass":
                verdict = "invalid"
                mutant.detail = f"the test on the unchanged RTL: {base}"
            if verdict == "killed":
                killed += 1
            elif verdict == "equivalent":
                proved += 1
            elif verdict == "survived" and mutant.waiver:
                verdict = "waived"
                waived += 1
            else:
                failures += 1
                print(f"FAILED: mutant {mutant.number} {mutant.path}:{mutant.line} "
                      f"{mutant.test.label} {verdict} {mutant.detail}")
            verdicts[mutant.number] = verdict
            output.write(f"{mutant.number}\t{mutant.path}\t{mutant.line}\t{mutant.test.label}\t"
                         f"{verdict}\t{mutant.seconds:.0f}\t{mutant.detail}\n")
    if arguments.record:
        record_results(arguments.table, verdicts)
    tally = {}
    for mutant in mutants:
        if mutant.result == "killed":
            tally[mutant.test.label] = tally.get(mutant.test.label, 0) + 1
    for label in sorted(tally):
        print(f"  {label:38} {tally[label]:2} killed")
    print(f"mutants: {killed} killed, {proved} proved equivalent, {waived} waived, "
          f"{failures} failed, "
          f"{elapsed:.0f} s with {arguments.jobs} jobs")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
