#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# netlist_top.py
# Synthesized core prepared for the system testbench
# -----------------------------------------------------------------------------

"""Write a copy of the synthesized mvd_top_traced under the name mvd_top, in
which the trace output ports become inner nets and the trace signals that the
system testbench reads (dut.trace_*) are declared with their package types and
driven from them. The copy takes the LANES parameter that the testbench
passes, which must match the netlist's."""

import argparse
import re
import sys

SOURCE_TOP = "mvd_top_traced"
TARGET_TOP = "mvd_top"

# Testbench name, element count (None for a single value), package type
TRACES = [
    ("trace_issue", "2", "trace_issue_t"),
    ("trace_srf", "TRACE_SRF_PORTS", "trace_srf_t"),
    ("trace_pred", "2", "trace_pred_t"),
    ("trace_dmem", None, "trace_dmem_t"),
    ("trace_vrf", "TRACE_VRF_PORTS", "trace_vrf_t"),
    ("trace_vpred", "2", "trace_vpred_t"),
    ("trace_acc", "2", "trace_acc_t"),
    ("trace_vmem", "2", "trace_vmem_t"),
    ("trace_csr", "TRACE_CSR_PORTS", "trace_csr_t"),
    ("trace_trap", None, "trace_trap_t"),
    ("trace_mmrf", None, "trace_mmrf_t"),
    ("trace_csr_sc_v1", None, "trace_csr_t"),
    ("trace_tmem", "2", "trace_tmem_t"),
]


class NetlistError(Exception):
    pass


def port_name(trace):
    return "o_" + trace


def split_header(module):
    """Header text up to and with its closing ');', and the rest of the body."""
    end = module.find(");")
    if end < 0:
        raise NetlistError(f"{SOURCE_TOP} has no end of its port list")
    return module[: end + 2], module[end + 2 :]


def rewrite(module, lanes):
    header, body = split_header(module)
    names = [name.strip() for name in header[header.index("(") + 1 : -2].split(",")]
    trace_ports = {port_name(trace) for trace, _, _ in TRACES}
    missing = sorted(trace_ports - set(names))
    if missing:
        raise NetlistError(f"trace ports missing from {SOURCE_TOP}: {', '.join(missing)}")
    kept = [name for name in names if name not in trace_ports]

    # Trace outputs become nets, with their widths as declared
    widths = {}
    for port in sorted(trace_ports):
        pattern = re.compile(r"^(\s*)output\s+\[(\d+):0\]\s+" + re.escape(port) + r"\s*;",
                             re.MULTILINE)
        found = pattern.findall(body)
        if len(found) != 1:
            raise NetlistError(f"output {port} declared {len(found)} times in {SOURCE_TOP}")
        widths[port] = int(found[0][1]) + 1
        body = pattern.sub(lambda match: f"{match.group(1)}wire [{match.group(2)}:0] {port};",
                           body)

    ports = ",\n    ".join(kept)
    header = (f"module {TARGET_TOP} #(\n    parameter int LANES = {lanes}\n) (\n    {ports}\n);")
    return header + body, widths


def adapter(widths, lanes):
    lines = ["", "  // Trace signals of the testbench, from the trace ports of the netlist"]
    for trace, count, type_name in TRACES:
        port = port_name(trace)
        width = widths[port]
        full_type = f"mvd_pkg::{type_name}"
        if count is None:
            lines.append(f"  {full_type} {trace};")
            lines.append(f"  assign {trace} = {port};")
            lines.append(f"  if ($bits({full_type}) != {width}) begin : g_{trace}_width")
            lines.append(f'    $error("{trace}: {width} bits in the netlist");')
            lines.append("  end")
            continue
        size = count if count.isdigit() else f"mvd_pkg::{count}"
        lines.append(f"  {full_type} {trace} [{size}];")
        lines.append(f"  for (genvar e = 0; e < {size}; e++) begin : g_{trace}")
        lines.append(f"    assign {trace}[e] = {port}[e*$bits({full_type})+:$bits({full_type})];")
        lines.append("  end")
        lines.append(f"  if ($bits({full_type}) * {size} != {width}) begin : g_{trace}_width")
        lines.append(f'    $error("{trace}: {width} bits in the netlist");')
        lines.append("  end")
    lines.append(f"  if (LANES != {lanes}) begin : g_lanes")
    lines.append(f'    $error("the netlist has {lanes} lanes");')
    lines.append("  end")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("-o", "--out", required=True)
    parser.add_argument("--lanes", type=int, default=16, help="LANES of the netlist")
    args = parser.parse_args()

    with open(args.netlist) as source:
        netlist = source.read()

    try:
        if re.search(r"^module\s+" + TARGET_TOP + r"\s*\(", netlist, re.MULTILINE):
            raise NetlistError(f"the netlist already holds a module {TARGET_TOP}")
        header = re.search(r"^module\s+" + SOURCE_TOP + r"\s*\(", netlist, re.MULTILINE)
        if header is None:
            raise NetlistError(f"no module {SOURCE_TOP} in the netlist")
        start = header.start()
        end = netlist.find("\nendmodule", start)
        if end < 0:
            raise NetlistError(f"{SOURCE_TOP} has no end")
        module, widths = rewrite(netlist[start:end], args.lanes)
        extra = adapter(widths, args.lanes)
    except NetlistError as error:
        print(f"netlist_top.py: {error}", file=sys.stderr)
        return 1

    with open(args.out, "w") as out:
        out.write(f"// Written by syn/sim/netlist_top.py from {args.netlist}\n")
        out.write(netlist[:start] + module + extra + netlist[end:])
    return 0


if __name__ == "__main__":
    sys.exit(main())
