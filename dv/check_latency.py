#!/usr/bin/env python3
# =============================================================================
# check_latency.py : interrupt and trigger latency from RTL commit logs
# =============================================================================

import argparse
import collections
import sys

IRQ_LATENCY = 6
TRIG_LATENCY = 4
STARTL_LATENCY = 2


class CheckError(Exception):
    pass


def read_log(path):
    issues = []
    traps = []
    with open(path) as source:
        for number, line in enumerate(source, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                cycle = int(fields[0])
                kind = fields[1].upper()
                if kind == "I":
                    issues.append((cycle, int(fields[2], 16), int(fields[3], 16)))
                elif kind == "T":
                    traps.append((cycle, int(fields[2], 16)))
            except (IndexError, ValueError):
                raise CheckError("%s:%d: unparsed line" % (path, number))
    issues.sort()
    return issues, traps


def read_stim(path):
    events = []
    with open(path) as source:
        for number, line in enumerate(source, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                if fields[1] == "irq":
                    events.append((int(fields[0]), "irq", int(fields[2]), int(fields[3])))
                elif fields[1] == "time":
                    events.append((int(fields[0]), "time", int(fields[2], 16), int(fields[3])))
                else:
                    raise ValueError
            except (IndexError, ValueError):
                raise CheckError("%s:%d: unparsed line" % (path, number))
    events.sort(key=lambda event: event[0])
    return events


# =============================================================================
# Interrupts
# =============================================================================

def irq_trials(stim, log, ivec):
    """Yields (rise cycle, line, latency or None, message) for every rising edge."""
    issues, traps = read_log(log)
    levels = {}
    for cycle, kind, line, level in read_stim(stim):
        if kind != "irq":
            continue
        rising = level == 1 and levels.get(line, 0) == 0
        levels[line] = level
        if not rising:
            continue
        later = [issue for issue in issues if issue[0] > cycle]
        if not later:
            yield cycle, line, None, "no packet issues after the rise"
            continue
        first = later[0]
        latency = first[0] - cycle
        handler = (ivec + 4 * line) & 0x7FF
        problems = []
        if first[1] != 0 or first[2] != handler:
            problems.append("first packet is stream %d pc %03x, not the handler at %03x"
                            % (first[1], first[2], handler))
        if not any(cycle < when <= first[0] and cause == 0x20 + line for when, cause in traps):
            problems.append("no interrupt entry of line %d logged" % line)
        yield cycle, line, latency, "; ".join(problems)


# =============================================================================
# Triggers
# =============================================================================

def port_time(events, cycle):
    base, step, start = 0, 1, 0
    for when, kind, value, rate in events:
        if kind == "time" and when <= cycle:
            base, step, start = value, rate, when
    return base + step * (cycle - start)


def trig_trials(stim, log, armed):
    """Yields (reach cycle, time, latency or None, message) for every armed time."""
    issues, _ = read_log(log)
    events = read_stim(stim)
    last = issues[-1][0] if issues else 0
    for time, kernel_pc, after in armed:
        reach = None
        for cycle in range(after, last + 1):
            if port_time(events, cycle) >= time:
                reach = cycle
                break
        if reach is None:
            yield None, time, None, "i_sys_time never reaches the armed time"
            continue
        starts = [issue[0] for issue in issues
                  if issue[1] == 1 and issue[2] == kernel_pc and issue[0] > reach]
        if not starts:
            yield reach, time, None, "kernel at %03x never starts" % kernel_pc
            continue
        yield reach, time, starts[0] - reach, ""


def read_armed(path):
    """Reads the '; armed TIME PC CYCLE' notes that the trial generator writes."""
    armed = []
    with open(path) as source:
        for number, line in enumerate(source, 1):
            fields = line.split()
            if fields[:2] != [";", "armed"]:
                continue
            try:
                armed.append((int(fields[2], 16), int(fields[3], 16), int(fields[4])))
            except (IndexError, ValueError):
                raise CheckError("%s:%d: unparsed line" % (path, number))
    if not armed:
        raise CheckError("%s holds no armed trials" % path)
    return armed


# =============================================================================
# Start_L
# =============================================================================

def startl_packets(load):
    """Returns the packet addresses whose CTL slot holds start_l."""
    words = {}
    with open(load) as source:
        for number, line in enumerate(source, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                words[int(fields[0], 16)] = int(fields[1], 16)
            except (IndexError, ValueError):
                raise CheckError("%s:%d: unparsed line" % (load, number))
    packets = set()
    for address, word in words.items():
        if address < 0x10000 and address % 32 == 8:
            ctl = word >> 32
            if ctl >> 26 == 0x0A:
                packets.add(address // 32)
    return packets


def startl_trials(load, log):
    """Yields (issue cycle, pc, latency, message) for every start_l that issues."""
    issues, _ = read_log(log)
    packets = startl_packets(load)
    kernel = [issue for issue in issues if issue[1] == 1]
    for cycle, stream, pc in issues:
        if stream != 0 or pc not in packets:
            continue
        later = [issue[0] for issue in kernel if issue[0] > cycle]
        if not later:
            yield cycle, "%03x" % pc, None, "no kernel packet follows"
            continue
        yield cycle, "%03x" % pc, later[0] - cycle, ""


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="latency of interrupt or trigger trials")
    parser.add_argument("kind", choices=["irq", "trig", "startl"])
    parser.add_argument("--run", action="append", default=[], required=True,
                        help="STIM:LOG for irq, STIM:LOG:SOURCE for trig, LOAD:LOG for startl")
    parser.add_argument("--ivec", type=lambda text: int(text, 0), default=0x700)
    parser.add_argument("--min-trials", type=int, default=1)
    args = parser.parse_args()

    expected = {"irq": IRQ_LATENCY, "trig": TRIG_LATENCY, "startl": STARTL_LATENCY}[args.kind]
    histogram = collections.Counter()
    failures = []
    trials = 0
    try:
        for run in args.run:
            paths = run.split(":")
            if args.kind == "irq" and len(paths) == 2:
                found = irq_trials(paths[0], paths[1], args.ivec)
            elif args.kind == "trig" and len(paths) == 3:
                found = trig_trials(paths[0], paths[1], read_armed(paths[2]))
            elif args.kind == "startl" and len(paths) == 2:
                found = startl_trials(paths[0], paths[1])
            else:
                raise CheckError("bad --run %s" % run)
            for cycle, what, latency, message in found:
                trials += 1
                histogram[latency] += 1
                if latency != expected or message:
                    failures.append("%s: cycle %s, %s: latency %s %s"
                                    % (paths[1], cycle, what, latency, message))
    except (OSError, CheckError) as error:
        print("LATENCY FAIL: %s" % error)
        return 1

    spread = sorted(key for key in histogram if key is not None)
    print("%s latency over %d trials: %s" % (args.kind, trials, ", ".join(
        "%s cycles x %d" % (key, histogram[key]) for key in spread + (
            [None] if None in histogram else []))))
    for failure in failures[:20]:
        print("  " + failure)
    if trials < args.min_trials:
        print("LATENCY FAIL: %d trials, %d needed" % (trials, args.min_trials))
        return 1
    if failures:
        print("LATENCY FAIL: %d of %d trials off %d cycles" % (len(failures), trials, expected))
        return 1
    print("LATENCY PASS: every trial took exactly %d cycles" % expected)
    return 0


if __name__ == "__main__":
    sys.exit(main())
