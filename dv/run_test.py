#!/usr/bin/env python3
# =============================================================================
# run_test.py : assemble, model, simulate and compare one test
# =============================================================================

import argparse
import os
import re
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CASES_DIR = os.path.join(ROOT, "dv", "tests", "cases")
GEN_DIR = os.path.join(ROOT, "dv", "gen")
ASSEMBLER = os.path.join(ROOT, "dv", "asm", "mvdasm.py")
DMA_REFERENCE = os.path.join(ROOT, "dv", "dma_reference.py")
TRACE_DECODER = os.path.join(ROOT, "dv", "trace_decode.py")
FFT_STORES = os.path.join(ROOT, "dv", "check_fft_stores.py")
KNOWN_FAILURES = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
LANES = 16
IMEM_AXI_END = 0x10000
# Bus tests whose trace is decoded without a commit log
TRACED_BUS_TESTS = {"bus_trace_reset"}
SHOWN_LINES = 8
BUS_TEST_CYCLES = 50000
# Program tests run beside the testbench's background DMA unless they opt out
BACKGROUND_DEFAULT = True
# TRC_SYNC that the testbench writes before the set-up
TRACE_SYNC_DEFAULT = 256
# ATB sink settings of a random program run as rand_<kind>_<seed>_stall_<name>
SINK_STALLS = {
    "random": ["+atb_stall=75", "+atb_stretch=48"],
    "long":   ["+atb_stall=2", "+atb_stretch=800"],
}
SINK_STALL_NAME = re.compile(r"(rand_[a-z]+_\d+)_stall_(%s)" % "|".join(SINK_STALLS))


class TestFailure(Exception):
    pass


class ModelOnly(Exception):
    """A program whose expected model error was seen, with no simulation."""


def run(command, log_path, what):
    with open(log_path, "w") as log:
        log.write("$ %s\n" % " ".join(shlex.quote(part) for part in command))
        log.flush()
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT)
    return result.returncode


def tail(path, count=SHOWN_LINES):
    try:
        with open(path) as source:
            return "".join(source.readlines()[-count:])
    except OSError:
        return "(no output)\n"


def known_failures():
    reasons = {}
    if os.path.exists(KNOWN_FAILURES):
        with open(KNOWN_FAILURES) as source:
            for line in source:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    reasons[name] = reason.strip()
    return reasons


# =============================================================================
# Steps
# =============================================================================

def source_of(test, work, lanes):
    generated = re.fullmatch(r"rand_([a-z]+)_(\d+)", test)
    seeded = re.fullmatch(r"([a-z0-9]+)_s(\d+)", test)
    if seeded and os.path.exists(os.path.join(GEN_DIR, seeded.group(1) + ".py")):
        generated = seeded
    if generated:
        name = generated.group(1) if generated is seeded else "rand_" + generated.group(1)
        generator = os.path.join(GEN_DIR, name + ".py")
        if not os.path.exists(generator):
            raise TestFailure("generator %s not found" % generator)
        source = os.path.join(work, test + ".s")
        log = os.path.join(work, "generate.log")
        command = [sys.executable, generator, "--seed", generated.group(2), "-o", source]
        if lanes != LANES:
            command += ["--lanes", str(lanes)]
        if run(command, log, "generate") != 0:
            raise TestFailure("generator failed:\n" + tail(log))
        return source
    source = os.path.join(CASES_DIR, test + ".s")
    if not os.path.exists(source):
        raise TestFailure("test program %s not found" % source)
    return source


def test_options(source):
    """Reads the ';!' lines of a program: 'background off' runs it without the
    background DMA, 'plusargs' adds simulator plusargs, 'reference dma'
    checks the DMA results with dv/dma_reference.py and its arguments,
    'dma timing' has the model time the DMA against the testbench memory,
    'kb_fft data D scratch S' gives the buffers of one kb_fft call, in call order,
    'trace off <reason>' runs it without the trace, 'decode off <reason>'
    traces it without decoding the capture, and 'trace expect NAME=N' fails
    the decode unless it counts at least N of NAME ('NAME==N' exactly N)."""
    background = BACKGROUND_DEFAULT
    plusargs = []
    reference = None
    timing = False
    trace = {"on": True, "decode": True, "reason": None, "expect": []}
    with open(source) as text:
        for line in text:
            if not line.startswith(";!"):
                continue
            words = line[2:].split()
            if words == ["background", "off"]:
                background = False
            elif words[:1] == ["plusargs"] and len(words) > 1:
                plusargs += words[1:]
            elif words[:2] == ["reference", "dma"]:
                reference = words[2:]
            elif words == ["dma", "timing"]:
                timing = True
            elif words[:1] == ["kb_fft"]:
                pass
            elif words[:2] == ["trace", "expect"] and len(words) == 3 and "=" in words[2]:
                trace["expect"].append(words[2])
            elif words[:2] in (["trace", "off"], ["decode", "off"]) and len(words) > 2:
                trace["decode"] = False
                trace["on"] = words[0] == "decode"
                trace["reason"] = " ".join(words[2:])
            else:
                raise TestFailure("unknown test option: %s" % line.strip())
    if timing and background:
        raise TestFailure("'dma timing' needs 'background off'")
    return background, plusargs, reference, timing, trace


def axi_settings(plusargs, seed):
    """Model options for the testbench memory that a program's plusargs set."""
    options = ["--seed", str(seed)]
    names = {"axi_latency": "--axi-latency", "axi_delay": "--axi-delay",
             "axi_reorder": "--axi-reorder", "axi_ar_period": "--axi-ar-period"}
    for plusarg in plusargs:
        name, _, value = plusarg.lstrip("+").partition("=")
        if name in names:
            options += [names[name], value]
    return options


def assemble(source, prefix, work):
    log = os.path.join(work, "assemble.log")
    if run([sys.executable, ASSEMBLER, source, "-o", prefix], log, "assemble") != 0:
        raise TestFailure("assembler failed:\n" + tail(log))


def run_model(model, prefix, work, max_cycles, background, expected=None, timing=None,
              lanes=LANES):
    if not os.path.exists(model):
        raise TestFailure("reference model %s not built" % model)
    log = os.path.join(work, "model.log")
    command = [model, "--lanes", str(lanes), "--load", prefix + ".load",
               "--check", prefix + ".check", "--apb", prefix + ".apb",
               "--stim", prefix + ".stim", "--log", os.path.join(work, "model.commit"),
               "--image", os.path.join(work, "model.img"), "--max-cycles", str(max_cycles),
               "--background", "1" if background else "0",
               "--trace-log", os.path.join(work, "model.trace")]
    if timing:
        command += timing
    status = run(command, log, "model")
    with open(os.path.join(work, "model.status"), "w") as out:
        out.write("%d\n" % status)
    if expected is not None:
        return
    if status != 0:
        kind = {1: "program error", 2: "watchdog"}.get(status, "exit %d" % status)
        raise TestFailure("model reported %s:\n%s" % (kind, tail(log)))


# A program that breaks a rule on purpose names the model's message in a
# comment line such as "; expect error: in-flight read of template 5"
EXPECT_ERROR = re.compile(r"^\s*[;#]\s*expect error:\s*(.+?)\s*$")


def expected_error(source):
    expected = []
    with open(source) as text:
        for line in text:
            match = EXPECT_ERROR.match(line)
            if match:
                expected.append(match.group(1))
    if len(expected) > 1:
        raise TestFailure("more than one expected error in %s" % source)
    return expected[0] if expected else None


def check_model_error(expected, work):
    """Passes only when the model stops on exactly the expected error."""
    log = os.path.join(work, "model.log")
    with open(log) as source:
        lines = source.read().splitlines()
    status = None
    messages = []
    for line in lines:
        if line.startswith("$ "):
            continue
        if line.startswith("mvd_model: "):
            messages.append(line[len("mvd_model: "):])
    with open(os.path.join(work, "model.status")) as source:
        status = int(source.read().strip())
    if status != 1:
        raise TestFailure("model exit %d, expected a program error: %s" % (status, expected))
    if len(messages) != 1 or expected not in messages[0]:
        raise TestFailure("model reported %d messages, expected exactly one holding '%s':\n%s"
                          % (len(messages), expected, "\n".join(messages[:SHOWN_LINES])))


def run_simulation(run_command, plusargs, work, name):
    log = os.path.join(work, name + ".log")
    command = shlex.split(run_command) + plusargs
    status = run(command, log, "simulate")
    with open(log) as source:
        text = source.read()
    if status != 0 or "TB RESULT: PASS" not in text:
        raise TestFailure("simulation failed (exit %d):\n%s" % (status, tail(log, 20)))


# TRC_STATUS reads depend on the sink and the FIFO, which the model does not
# follow, so only their reserved bits [31:18] are compared
TRACE_STATUS_READ = re.compile(r"(\d+ b a0c )([0-9a-f]{8})")
TRACE_STATUS_COMPARED = 0xFFFC0000


def normalized(path):
    if not os.path.exists(path):
        raise TestFailure("%s was not written" % path)
    with open(path) as source:
        lines = [line.strip().lower() for line in source if line.strip()]
    for index, line in enumerate(lines):
        match = TRACE_STATUS_READ.fullmatch(line)
        if match:
            lines[index] = "%s%08x" % (match.group(1),
                                       int(match.group(2), 16) & TRACE_STATUS_COMPARED)
    return sorted(lines)


def compare(expected_path, seen_path, what):
    expected = normalized(expected_path)
    seen = normalized(seen_path)
    if expected == seen:
        return
    first = 0
    while first < min(len(expected), len(seen)) and expected[first] == seen[first]:
        first += 1
    report = ["%s differs from line %d of %d (model) and %d (RTL)"
              % (what, first + 1, len(expected), len(seen))]
    for line in expected[first:first + SHOWN_LINES]:
        report.append("  model: " + line[:160])
    for line in seen[first:first + SHOWN_LINES]:
        report.append("  RTL:   " + line[:160])
    raise TestFailure("\n".join(report))


def dma_beats_line(work, sim_name):
    """The simulation's log, without its CNT_DMA_BEATS line when the model has
    none, which it leaves out beside a program DMA channel or random delays."""
    seen = os.path.join(work, sim_name + ".commit")
    if any(line.split()[1:3] == ["k", "30d"] for line in normalized(os.path.join(work,
                                                                           "model.commit"))):
        return seen
    kept = os.path.join(work, sim_name + ".compared")
    with open(seen) as source, open(kept, "w") as out:
        for line in source:
            if line.lower().split()[1:3] != ["k", "30d"]:
                out.write(line)
    return kept


def compare_after_failure(failure, work, sim_name):
    """Adds the first log difference to a failed run, where both logs exist."""
    expected = os.path.join(work, "model.commit")
    seen = os.path.join(work, sim_name + ".commit")
    if not (os.path.exists(expected) and os.path.exists(seen)):
        return str(failure)
    try:
        compare(expected, seen, "commit log")
    except TestFailure as difference:
        return "%s\n%s" % (failure, difference)
    return str(failure)


def check_numeric(test, prefix, image, work):
    """Runs the NumPy check of a program that has one beside its source."""
    script = os.path.join(ROOT, "dv", "tests", "cases", test + ".py")
    seeded = re.fullmatch(r"([a-z0-9]+)_s\d+", test)
    if not os.path.exists(script) and seeded:
        script = os.path.join(ROOT, "dv", "tests", "cases", seeded.group(1) + ".py")
    if not os.path.exists(script):
        return
    log = os.path.join(work, "numeric.log")
    if run([sys.executable, script, "--load", prefix + ".load", "--image", image],
           log, "numeric check") != 0:
        raise TestFailure("NumPy check failed:\n" + tail(log))


def check_fft_stores(source, work, sim_name):
    """Every program that holds kb_fft has each byte that the kernel writes
    checked against the buffers that the program declares for the call."""
    with open(source) as text:
        if not any(line.split()[:2] == [".kernel", "kb_fft"] for line in text):
            return
    log = os.path.join(work, "fft_stores.log")
    if run([sys.executable, FFT_STORES, "--source", source,
            "--log", os.path.join(work, sim_name + ".commit")], log, "kb_fft stores") != 0:
        raise TestFailure("kb_fft store check failed:\n" + tail(log))


def check_dma(prefix, work, sim_name, arguments):
    """Checks the DMA status and destinations against the Python reference."""
    log = os.path.join(work, "dma_reference.log")
    command = [sys.executable, DMA_REFERENCE, "--load", prefix + ".load", "--apb", prefix + ".apb",
               "--stim", prefix + ".stim", "--log", os.path.join(work, sim_name + ".commit"),
               "--image", os.path.join(work, sim_name + ".img")] + arguments
    if run(command, log, "DMA reference") != 0:
        raise TestFailure("DMA reference check failed:\n" + tail(log))


# =============================================================================
# Main
# =============================================================================

def imem_written(stim_path):
    """A stimulus AXI write into the IMEM changes the image that the trace
    decoder reads, so such a program is not decoded."""
    with open(stim_path) as source:
        for line in source:
            words = line.split()
            if len(words) > 2 and words[1] == "axiw" and int(words[2], 16) < IMEM_AXI_END:
                return True
    return False


def trace_setup(trace, plusargs):
    """Model options for the trace registers that the testbench writes ahead
    of the set-up, with the period that +trace_sync gives."""
    if not trace["on"]:
        return []
    period = TRACE_SYNC_DEFAULT
    for plusarg in plusargs:
        if plusarg.startswith("+trace_sync="):
            period = int(plusarg.split("=", 1)[1])
    return ["--trace-setup", str(period)]


def check_trace(prefix, work, sim_name, expect, commit=True):
    """Decodes the captured trace bytes against the program image and
    compares both streams with the model's commit log."""
    capture = os.path.join(work, sim_name + ".atb")
    if not os.path.exists(capture):
        raise TestFailure("trace capture %s was not written" % capture)
    log = os.path.join(work, "trace_decode.log")
    command = [sys.executable, TRACE_DECODER, "--load", prefix + ".load",
               "--capture", capture, "--stim", prefix + ".stim"]
    if commit:
        command += ["--commit", os.path.join(work, "model.commit"),
                    "--model-trace", os.path.join(work, "model.trace")]
    for expectation in expect:
        command += ["--expect", expectation]
    if run(command, log, "trace decode") != 0:
        raise TestFailure("trace decode failed:\n" + tail(log))


def main():
    parser = argparse.ArgumentParser(description="run one Meilen-VDSP test")
    parser.add_argument("test")
    parser.add_argument("--sim", choices=["main", "verilator"], default="main",
                        help="which simulator the run command belongs to")
    parser.add_argument("--run-cmd", required=True,
                        help="simulator command line, to which the plusargs are added")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--model", default=os.path.join(ROOT, "build", "model", "mvd_model"))
    parser.add_argument("--work", default=None, help="folder for the test's files")
    parser.add_argument("--results", default=os.path.join(ROOT, "build", "results"))
    parser.add_argument("--result-name", default=None)
    parser.add_argument("--max-cycles", type=int, default=200000)
    parser.add_argument("--lanes", type=int, default=LANES, choices=[4, 16],
                        help="lanes of the model, which must match the simulator's build")
    args = parser.parse_args()

    result_name = args.result_name or args.test
    # Generators that place stimulus on the model's timeline find it here
    os.environ["MVD_MODEL"] = os.path.abspath(args.model)
    work = os.path.abspath(args.work or os.path.join(ROOT, "build", "tests", result_name))
    os.makedirs(work, exist_ok=True)
    os.makedirs(args.results, exist_ok=True)
    sim_name = "sim_" + args.sim
    common = ["+seed=%d" % args.seed, "+max_cycles=%d" % args.max_cycles]

    try:
        bus = re.fullmatch(r"bus_([a-z_]+)", args.test)
        if bus:
            plusargs = ["+seed=%d" % args.seed, "+max_cycles=%d" % BUS_TEST_CYCLES,
                        "+bus_test=" + bus.group(1)]
            # A bus test that runs a program finds its source among the cases
            program = os.path.join(CASES_DIR, args.test + ".s")
            capture = os.path.join(work, sim_name + ".atb")
            plusargs.append("+atb_capture=" + capture)
            if os.path.exists(program):
                prefix = os.path.join(work, args.test)
                assemble(program, prefix, work)
                plusargs.append("+load=" + prefix + ".load")
            run_simulation(args.run_cmd, plusargs, work, sim_name)
            # A bus test has no model, so its trace after the last reset is
            # only decoded, which fails on any packet that does not follow
            if args.test in TRACED_BUS_TESTS:
                check_trace(prefix, work, sim_name, [], commit=False)
        else:
            program = args.test
            sink = []
            stalled = SINK_STALL_NAME.fullmatch(args.test)
            if stalled:
                program = stalled.group(1)
                sink = SINK_STALLS[stalled.group(2)]
            source = source_of(program, work, args.lanes)
            prefix = os.path.join(work, program)
            assemble(source, prefix, work)
            background, extra, reference, timing, trace = test_options(source)
            extra = sink + extra
            # The background regions lie above the 32 KiB that a 4-lane VMEM
            # half holds, and the AXI subordinate reaches only 16 bytes of each
            # of its lines there, so the 4-lane runs go without background DMA
            if args.lanes != LANES:
                background = False
            expected = expected_error(source)
            memory = axi_settings(extra, args.seed)
            setup = trace_setup(trace, extra)
            run_model(args.model, prefix, work, args.max_cycles, background, expected,
                      (["--dma-timing", "1"] + memory if timing else []) + setup, args.lanes)
            if expected is not None:
                check_model_error(expected, work)
                raise ModelOnly()
            plusargs = extra + common + ["+background=%d" % background,
                                         "+load=" + prefix + ".load", "+check=" + prefix + ".check",
                                 "+apb=" + prefix + ".apb", "+stim=" + prefix + ".stim",
                                 "+log=" + os.path.join(work, sim_name + ".commit"),
                                 "+image=" + os.path.join(work, sim_name + ".img")]
            if timing:
                plusargs.append("+irq_out=1")
            if trace["on"]:
                plusargs.append("+atb_capture=" + os.path.join(work, sim_name + ".atb"))
            else:
                plusargs.append("+trace=0")
            if trace["decode"] and imem_written(prefix + ".stim"):
                trace["decode"] = False
                trace["reason"] = "the stimulus writes the IMEM during the run"
            if not trace["decode"]:
                print("trace decode skipped: %s" % trace["reason"])
            starts = os.path.join(work, "background_starts.txt")
            if background:
                plusargs.append("+bg_starts=" + starts)
            try:
                run_simulation(args.run_cmd, plusargs, work, sim_name)
            except TestFailure as failure:
                raise TestFailure(compare_after_failure(failure, work, sim_name))

            # Run again with the background STARTs that the testbench recorded
            seen = os.path.join(work, sim_name + ".commit")
            if background:
                run_model(args.model, prefix, work, args.max_cycles, background, None,
                          ["--background-starts", starts] + memory + setup, args.lanes)
                seen = dma_beats_line(work, sim_name)
            compare(os.path.join(work, "model.commit"), seen, "commit log")
            if not any(line.split()[1:2] == ["h"]
                       for line in normalized(os.path.join(work, "model.commit"))):
                raise TestFailure("commit logs hold no halt event")
            compare(os.path.join(work, "model.img"), os.path.join(work, sim_name + ".img"),
                    "memory image")
            check_numeric(program, prefix, os.path.join(work, sim_name + ".img"), work)
            check_fft_stores(source, work, sim_name)
            if reference is not None:
                check_dma(prefix, work, sim_name, reference)
            if trace["decode"]:
                check_trace(prefix, work, sim_name, trace["expect"])
        verdict = "PASS"
        detail = ""
    except ModelOnly:
        verdict = "PASS"
        detail = ""
        args.sim = "model, expected error"

    except TestFailure as failure:
        verdict = "FAIL"
        detail = str(failure)

    reasons = known_failures()
    known = reasons.get(result_name, reasons.get(args.test))
    with open(os.path.join(args.results, result_name + ".result"), "w") as out:
        out.write(verdict + "\n")
    if verdict == "PASS":
        print("TEST PASSED %s (%s)" % (result_name, args.sim))
        return 0
    print("TEST FAILED %s (%s)" % (result_name, args.sim))
    if known is not None:
        print("known failure: %s" % known)
    print(detail)
    return 1


if __name__ == "__main__":
    sys.exit(main())
