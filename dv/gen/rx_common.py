#!/usr/bin/env python3
# =============================================================================
# rx_common.py : receive-chain symbols, references and program text
# =============================================================================

import numpy as np

POINTS        = 4096
ANTENNAS      = 4
LANES         = 16
PILOT_SPACING = 16
PILOTS        = POINTS // PILOT_SPACING
QPSK_END      = 2048
COMBINE_SHIFT = 15
THRESHOLD_Q16 = 41449
PILOT_SEED    = 7
AMPLITUDE     = 4000.0
NOISE_DB      = -30.0
TAPS          = 6

AXI_VMEM = 0x40000
AXI_DMEM = 0x10000


# =============================================================================
# Resource grid
# =============================================================================

def pilot_symbols():
    """Known QPSK pilots on every 16th subcarrier, the same on every antenna."""
    rng = np.random.default_rng(PILOT_SEED)
    bits = rng.integers(0, 2, size=(PILOTS, 2))
    return ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2)


def is_pilot(k):
    return k % PILOT_SPACING == 0


def data_carriers(first, count):
    return [k for k in range(first, first + count) if not is_pilot(k)]


def modulate(rng):
    """Random data on every subcarrier, QPSK below QPSK_END and 16-QAM above,
    with the pilots in place. Returns the symbols and the bits of each RE."""
    x = np.zeros(POINTS, dtype=complex)
    bits = np.zeros(POINTS, dtype=int)
    raw = rng.integers(0, 2, size=(POINTS, 4))
    for k in range(POINTS):
        b = raw[k]
        if k < QPSK_END:
            x[k] = ((1 - 2 * b[0]) + 1j * (1 - 2 * b[1])) / np.sqrt(2)
            bits[k] = b[0] | (b[1] << 1)
        else:
            re = (1 - 2 * b[0]) * (1 + 2 * b[2])
            im = (1 - 2 * b[1]) * (1 + 2 * b[3])
            x[k] = (re + 1j * im) / np.sqrt(10)
            bits[k] = b[0] | (b[1] << 1) | (b[2] << 2) | (b[3] << 3)
    x[::PILOT_SPACING] = pilot_symbols()
    bits[::PILOT_SPACING] = -1
    return x, bits


def channel(rng):
    """Frequency response of a few Rayleigh taps per antenna, mean power one."""
    profile = np.exp(-np.arange(TAPS) / 2.0)
    profile /= profile.sum()
    response = []
    for _ in range(ANTENNAS):
        taps = (rng.normal(size=TAPS) + 1j * rng.normal(size=TAPS)) * np.sqrt(profile / 2)
        response.append(np.fft.fft(taps, POINTS))
    return np.array(response)


def received(seed, amplitude=AMPLITUDE):
    """Subcarrier values of the four antennas after the FFT, before
    quantization, with the symbols and bits sent."""
    rng = np.random.default_rng(seed)
    x, bits = modulate(rng)
    h = channel(rng)
    noise = (rng.normal(size=h.shape) + 1j * rng.normal(size=h.shape)) / np.sqrt(2)
    noise *= amplitude * 10 ** (NOISE_DB / 20)
    return amplitude * h * x + noise, x, bits


def time_symbol(seed, rms=4000.0):
    """Time samples of the four antennas, scaled to the given rms per part
    and rounded, with the symbols and bits sent. The FFT of these samples is
    the received symbol."""
    y, x, bits = received(seed)
    samples = np.fft.ifft(y, axis=1)
    samples *= rms / np.sqrt(np.mean(np.abs(samples) ** 2) / 2)
    return quantize(samples), x, bits


def quantize(values):
    re = np.clip(np.round(values.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(values.imag), -32768, 32767).astype(np.int64)
    return re + 1j * im


# =============================================================================
# Words
# =============================================================================

def to_words(values):
    values = np.asarray(values)
    re = np.asarray(np.round(values.real), dtype=np.int64) & 0xFFFF
    im = np.asarray(np.round(values.imag), dtype=np.int64) & 0xFFFF
    return [int(r | (i << 16)) for r, i in zip(re.ravel(), im.ravel())]


def from_words(words):
    words = np.asarray(words, dtype=np.int64)
    re = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    im = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return re + 1j * im


def q15(value):
    return int(max(-32768, min(32767, round(value * 32768))))


def data_lines(address, words, per_line=8):
    lines = [".data 0x%x" % address]
    for start in range(0, len(words), per_line):
        chunk = words[start:start + per_line]
        lines.append("    .word " + ", ".join("0x%08x" % w for w in chunk))
    return lines


def read_image(path):
    memory = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 2:
                raise ValueError("%s: unparsed line '%s'" % (path, line.strip()))
            address, word = int(fields[0], 16), int(fields[1], 16)
            for byte in range(8):
                memory[address + byte] = (word >> (8 * byte)) & 0xFF
    return memory


def image_words(memory, address, count):
    words = []
    for index in range(count):
        base = address + 4 * index
        words.append(sum(memory[base + k] << (8 * k) for k in range(4)))
    return words


def image_bytes(memory, address, count):
    return [memory[address + k] for k in range(count)]


# =============================================================================
# References in double precision
# =============================================================================

def ls_pilots(y):
    """Least squares at the pilots: Y times the conjugate of the known pilot,
    which has unit modulus."""
    return y[:, ::PILOT_SPACING] * np.conj(pilot_symbols())[None, :]


def interpolate(hp):
    """Linear interpolation between neighbouring pilots. The response of the
    taps repeats every 4096 subcarriers, so the last block ends on pilot 0."""
    nxt = np.roll(hp, -1, axis=1)
    weight = (np.arange(PILOT_SPACING) / PILOT_SPACING)[None, None, :]
    h = hp[:, :, None] * (1 - weight) + nxt[:, :, None] * weight
    return h.reshape(hp.shape[0], POINTS)


def combine(y, h, shift=COMBINE_SHIFT):
    """Maximum-ratio combining without the division: z = sum conj(H) Y and
    g = sum |H|^2, both scaled down by 2^shift. z / g estimates the symbol."""
    z = np.sum(np.conj(h) * y, axis=0) / 2.0 ** shift
    g = np.sum(np.abs(h) ** 2, axis=0) / 2.0 ** shift
    return z, g


def demap(z_word, g_word, sixteen):
    """Hard decision of one RE from its words, exactly as specified: bit 0 and
    bit 1 are the signs of the real and imaginary parts, and for 16-QAM bits 2
    and 3 are set where |part| x 65536 exceeds 41449 x g."""
    z = from_words([z_word])[0]
    re, im = int(z.real), int(z.imag)
    g = int(from_words([g_word])[0].real)
    bits = (1 if re < 0 else 0) | (2 if im < 0 else 0)
    if sixteen:
        limit = THRESHOLD_Q16 * g
        bits |= 4 if abs(re) * 65536 > limit else 0
        bits |= 8 if abs(im) * 65536 > limit else 0
    return bits


def combined_words(seed, first, count):
    """z and g words of a window of subcarriers, from the double-precision
    chain on the quantized symbol, as the DMA leaves them in the DMEM for a
    later demap. Returns the z words, g words and bits sent."""
    y, _, bits = received(seed)
    y = quantize(y)
    z, g = combine(y, interpolate(ls_pilots(y)))
    window = slice(first, first + count)
    return to_words(quantize(z[window])), to_words(quantize(g[window] + 0j)), bits[window]


def sqnr_db(reference, seen):
    error = np.sum(np.abs(reference - seen) ** 2)
    power = np.sum(np.abs(reference) ** 2)
    return float("inf") if error == 0 else 10 * np.log10(power / error)
