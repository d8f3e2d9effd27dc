# =============================================================================
# vmem_map.py : VMEM footprints of generated programs at either lane count
# =============================================================================

# A VMEM line holds LANES x 4 bytes, and the AXI subordinate reaches line L of
# a half at 64 L, so at 4 lanes only bytes 0 to 15 of each 64-byte AXI line are
# stored. These helpers place program data and check regions through that map.

AXI_VMEM = 0x40000
AXI_LINE = 64


def line_bytes(lanes):
    return 4 * lanes


def axi_address(address, lanes):
    """AXI address of the VMEM byte at the 18-bit core address."""
    width = line_bytes(lanes)
    half = address & 0x20000
    offset = address & 0x1FFFF
    return AXI_VMEM + half + (offset // width) * AXI_LINE + offset % width


def data_lines(address, values, lanes, per_line=16):
    """Assembler lines that load the bytes from the core address on."""
    width = line_bytes(lanes)
    lines = []
    for start in range(0, len(values), per_line):
        chunk = values[start:start + per_line]
        if width >= AXI_LINE:
            if start == 0:
                lines.append(".data 0x%05x" % axi_address(address, lanes))
        else:
            for part in range(0, len(chunk), width):
                lines.append(".data 0x%05x" % axi_address(address + start + part, lanes))
                lines.append("    .byte " + ", ".join("0x%02x" % value
                                                     for value in chunk[part:part + width]))
            continue
        lines.append("    .byte " + ", ".join("0x%02x" % value for value in chunk))
    return lines


def check_line(address, length, lanes):
    """Check region that covers the core bytes from the address on."""
    width = line_bytes(lanes)
    if width >= AXI_LINE:
        return ".check 0x%05x %d" % (axi_address(address, lanes), length)
    first = axi_address(address - address % width, lanes)
    count = (address % width + length + width - 1) // width
    return ".check 0x%05x %d" % (first, count * AXI_LINE)
