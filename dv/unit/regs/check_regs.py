#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# check_regs.py : register header against the shared package
# -----------------------------------------------------------------------------
"""Compares every value of include/mvd_regs.h that has a twin in mvd_pkg."""

import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))

# Header name -> package name
PAIRS = {
    "MVD_APB_ID": "APB_ID", "MVD_APB_CTRL": "APB_CTRL", "MVD_APB_STATUS": "APB_STATUS",
    "MVD_APB_TRAP_CAUSE": "APB_TRAP_CAUSE", "MVD_APB_TRAP_PC": "APB_TRAP_PC",
    "MVD_APB_START_PC": "APB_START_PC", "MVD_APB_CYCLE_LO": "APB_CYCLE_LO",
    "MVD_APB_CYCLE_HI": "APB_CYCLE_HI", "MVD_APB_TRAP_TVAL": "APB_TRAP_TVAL",
    "MVD_APB_PARITY_INJ_LO": "APB_PARITY_INJ_LO", "MVD_APB_PARITY_INJ_HI": "APB_PARITY_INJ_HI",
    "MVD_CORE_ID": "CORE_ID",
    "MVD_AXI_IMEM_BASE": "AXI_IMEM_BASE", "MVD_AXI_DMEM_BASE": "AXI_DMEM_BASE",
    "MVD_AXI_VMEM_BASE": "AXI_VMEM_BASE", "MVD_AXI_TMEM_BASE": "AXI_TMEM_BASE",
    "MVD_AXI_IMEM_SIZE": "AXI_IMEM_SIZE", "MVD_AXI_DMEM_SIZE": "AXI_DMEM_SIZE",
    "MVD_AXI_VMEM_SIZE": "AXI_VMEM_SIZE", "MVD_AXI_TMEM_SIZE": "AXI_TMEM_SIZE",
}
CSRS = ["STATUS", "EPC", "ESTATUS", "ESEQ", "CAUSE", "TVAL", "IVEC", "TVEC", "BEXP", "SC0",
        "SC1", "MCFG", "BCQ_COUNT", "BCQ_DATA", "CYCLE_LO", "CYCLE_HI", "LP0_START", "LP0_END",
        "LP0_COUNT", "LP1_START", "LP1_END", "LP1_COUNT"]
TRAPS = ["ILLEGAL", "HALF_CONFLICT", "MMRF_DOUBLE", "ACC_DOUBLE", "LOOSE_VECTOR", "BCQ_EMPTY",
         "COUPLING", "KERNEL_OVERWRITE", "HANDLER_COUPLING", "DMEM_ALIGN", "DMEM_RANGE",
         "VMEM_PARITY"]
CTRL_BITS = ["RUN", "HALT", "STEP", "TRAP_HALT"]


def sv_number(text):
    text = text.strip().replace("_", "")
    sized = re.fullmatch(r"\d*'([hdb])([0-9a-fA-F]+)", text)
    if sized:
        return int(sized.group(2), {"h": 16, "d": 10, "b": 2}[sized.group(1)])
    return int(text, 0)


def main():
    header = open(os.path.join(ROOT, "include", "mvd_regs.h")).read()
    package = open(os.path.join(ROOT, "rtl", "pkg", "mvd_pkg.sv")).read()
    defines = {name: int(value, 0) for name, value in
               re.findall(r"#define\s+(\w+)\s+\(?(0x[0-9A-Fa-f]+|\d+)u?\)?\s*$", header, re.M)}
    shifts = {name: 1 << int(bit) for name, bit in
              re.findall(r"#define\s+(\w+)\s+\(1u << (\d+)\)", header)}
    params = {}
    for name, value in re.findall(r"localparam\s+[^=;]*?\b(\w+)\s*=\s*([^;]+);", package):
        try:
            params[name] = sv_number(value)
        except ValueError:
            pass
    enums = {name: sv_number(value) for name, value in
             re.findall(r"\b(TRAP_\w+)\s*=\s*([0-9]+'d[0-9]+)", package)}

    pairs = dict(PAIRS)
    pairs.update({"MVD_CSR_" + name: "CSR_" + name for name in CSRS})
    checks = [(h, defines.get(h), p, params.get(p)) for h, p in pairs.items()]
    checks += [("MVD_TRAP_" + t, defines.get("MVD_TRAP_" + t), "TRAP_" + t,
                enums.get("TRAP_" + t)) for t in TRAPS]
    checks += [("MVD_CTRL_" + b, shifts.get("MVD_CTRL_" + b), "CTRL_" + b,
                None if params.get("CTRL_" + b) is None else 1 << params["CTRL_" + b])
               for b in CTRL_BITS]
    checks.append(("MVD_CSR_VA_ADDR(0)", 0x040, "CSR_VA_ADDR", params.get("CSR_VA_ADDR")))
    checks.append(("MVD_CSR_VA_MODE(0)", 0x060, "CSR_VA_MODE", params.get("CSR_VA_MODE")))

    failed = 0
    for header_name, header_value, package_name, package_value in checks:
        if header_value is None or package_value is None or header_value != package_value:
            print("MISMATCH %s=%s %s=%s" % (header_name, header_value, package_name,
                                            package_value))
            failed += 1
    print("%d values compared, %d mismatches" % (len(checks), failed))
    if failed:
        return 1
    print("TEST PASSED unit_regs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
