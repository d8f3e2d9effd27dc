#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# netlist_top.py
# Synthesized core prepared for the system testbench
# -----------------------------------------------------------------------------

"""Write a copy of the synthesized mvd_top in which the trace signals that the
system testbench reads (dut.trace_*) are declared with their package types
and driven from the nets that synthesis kept by name. The copy also takes the
LANES parameter that the testbench passes, which must match the netlist's.

A net of an unpacked array holds element 0 in its top bits, as a packed
concatenation does."""

import argparse
import re
import sys

LANES = 16

# Testbench name, index or element count, package type, kept net
TRACES = [
    ("trace_issue", "[0]", "trace_issue_t", "trace_issue[0]"),
    ("trace_issue", "[1]", "trace_issue_t", "trace_issue[1]"),
    ("trace_csr", "[TRACE_CSR_CSRW]", "trace_csr_t", "u_dispatch.o_trace_csr0"),
    ("trace_csr", "[TRACE_CSR_VL0]", "trace_csr_t", "u_vmem.o_trace_csr1"),
    ("trace_csr", "[TRACE_CSR_VL1]", "trace_csr_t", "u_vmem.o_trace_csr2"),
    ("trace_csr", "[TRACE_CSR_SC]", "trace_csr_t", "u_lane_array.o_trace_csr3"),
    ("trace_csr", "[TRACE_CSR_BEXP]", "trace_csr_t", "u_lane_array.o_trace_bexp"),
    ("trace_csr", "[TRACE_CSR_MCFG]", "trace_csr_t", "u_mmrf.o_trace_csr"),
    ("trace_csr", "[TRACE_CSR_BPOP]", "trace_csr_t", "bpop_wr"),
    ("trace_csr_sc_v1", None, "trace_csr_t", "u_lane_array.o_trace_csr3_v1"),
    ("trace_trap", None, "trace_trap_t", "u_csr.o_trace_trap"),
    ("trace_dmem", None, "trace_dmem_t", "u_scalar.o_trace_dmem"),
    ("trace_mmrf", None, "trace_mmrf_t", "u_mmrf.o_trace_mmrf"),
    ("trace_srf", "TRACE_SRF_PORTS", "trace_srf_t", "u_scalar.o_trace_srf"),
    ("trace_pred", "2", "trace_pred_t", "u_scalar.o_trace_pred"),
    ("trace_vrf", "TRACE_VRF_PORTS", "trace_vrf_t", "u_lane_array.o_trace_vrf"),
    ("trace_vpred", "2", "trace_vpred_t", "u_lane_array.o_trace_vpred"),
    ("trace_acc", "2", "trace_acc_t", "u_lane_array.o_trace_acc"),
    ("trace_vmem", "2", "trace_vmem_t", "u_vmem.o_trace_vmem"),
    ("trace_tmem", "2", "trace_tmem_t", "u_shuf.o_trace_tmem"),
]

# Unpacked sizes of the signals driven by index
INDEXED_SIZES = {"trace_issue": "2", "trace_csr": "TRACE_CSR_PORTS"}


def escaped(name):
    return "\\" + name + " "


def kept_bits(netlist, net):
    """Bit indices of the kept net, from its wire declarations."""
    pattern = re.compile(r"^\s*wire\s+\\" + re.escape(net) + r"\[(\d+)\]\s*;", re.MULTILINE)
    bits = sorted(int(match.group(1)) for match in pattern.finditer(netlist))
    if not bits or bits != list(range(len(bits))):
        raise ValueError(f"kept net {net} is missing or has gaps ({len(bits)} bits)")
    return len(bits)


def adapter(netlist):
    lines = ["", "  // Trace signals of the testbench, from the nets kept by name"]
    declared = set()
    for name, index, type_name, net in TRACES:
        width = kept_bits(netlist, net)
        bits = ", ".join(escaped(f"{net}[{bit}]") for bit in range(width - 1, -1, -1))
        full_type = f"mvd_pkg::{type_name}"
        if index is None:
            lines.append(f"  {full_type} {name};")
            lines.append(f"  assign {name} = {{{bits}}};")
            lines.append(f"  if ($bits({full_type}) != {width}) begin : g_{name}_width")
            lines.append(f'    $error("{name}: {width} kept bits");')
            lines.append("  end")
        elif index.startswith("["):
            if name not in declared:
                size = INDEXED_SIZES[name]
                size = size if size.isdigit() else f"mvd_pkg::{size}"
                lines.append(f"  {full_type} {name} [{size}];")
                declared.add(name)
            position = index[1:-1]
            position = position if position.isdigit() else f"mvd_pkg::{position}"
            label = re.sub(r"\W", "_", f"{name}_{index}").strip("_").lower()
            lines.append(f"  assign {name}[{position}] = {{{bits}}};")
            lines.append(f"  if ($bits({full_type}) != {width}) begin : g_{label}_width")
            lines.append(f'    $error("{name}{index}: {width} kept bits");')
            lines.append("  end")
        else:
            count = index if index.isdigit() else f"mvd_pkg::{index}"
            lines.append(f"  {full_type} {name} [{count}];")
            lines.append(f"  logic [{width - 1}:0] {name}_bits;")
            lines.append(f"  assign {name}_bits = {{{bits}}};")
            lines.append(f"  for (genvar e = 0; e < {count}; e++) begin : g_{name}")
            lines.append(f"    assign {name}[e] = {name}_bits[({count} - 1 - e) * "
                         f"$bits({full_type}) +: $bits({full_type})];")
            lines.append("  end")
            lines.append(f"  if ($bits({full_type}) * {count} != {width}) "
                         f"begin : g_{name}_width")
            lines.append(f'    $error("{name}: {width} kept bits");')
            lines.append("  end")
    lines.append(f"  if (LANES != {LANES}) begin : g_lanes")
    lines.append(f'    $error("the netlist has {LANES} lanes");')
    lines.append("  end")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("-o", "--out", required=True)
    args = parser.parse_args()

    with open(args.netlist) as source:
        netlist = source.read()

    header = re.search(r"^module mvd_top\s*\(", netlist, re.MULTILINE)
    if header is None or netlist.count("\nmodule ") + netlist.startswith("module ") < 1:
        print("netlist_top.py: no module mvd_top in the netlist", file=sys.stderr)
        return 1
    start = header.start()
    end = netlist.find("\nendmodule", start)
    if end < 0:
        print("netlist_top.py: mvd_top has no end", file=sys.stderr)
        return 1

    try:
        extra = adapter(netlist[start:end])
    except ValueError as error:
        print(f"netlist_top.py: {error}", file=sys.stderr)
        return 1

    body = netlist[start:end].replace("module mvd_top", f"module mvd_top #(\n    parameter int LANES = {LANES}\n)", 1)
    text = netlist[:start] + body + extra + netlist[end:]
    with open(args.out, "w") as out:
        out.write("// Written by syn/sim/netlist_top.py from the synthesized netlist\n")
        out.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
