"""Time formats, stamp rules and edge arithmetic.

Units: stamps and latencies in 1/64 tick, air times in 2^-16 tick (48.16),
internal network time in 2^-40 tick, sim times in fs. Every function works
modulo the field width given by the interface specification.
"""

from fractions import Fraction

LOCAL_BITS = 48
PHASE_BITS = 6
STAMP_BITS = LOCAL_BITS + PHASE_BITS
AIR_FRAC_BITS = 16
AIR_BITS = 64
CORR_BITS = 32
LOCAL_MASK = (1 << LOCAL_BITS) - 1
STAMP_MASK = (1 << STAMP_BITS) - 1
AIR_MASK = (1 << AIR_BITS) - 1
CORR_MASK = (1 << CORR_BITS) - 1
NOMINAL_PERIOD_FS = 12_500_000

# Cycle latencies of the flood unit
CLASSIFY_DELAY = 2
ROOT_SYNC_TO_VALID = 2
RELEASE_TO_VALID = 3


def period_fs(ppm):
    """Clock period in whole fs of an 80 MHz clock that runs ppm fast."""
    return round(Fraction(NOMINAL_PERIOD_FS) / (1 + Fraction(ppm) / 1_000_000))


def rx_stamp(local, phase, rx_latency):
    """Stamp of an SFD strobe sampled at the edge with local time `local`."""
    return (local * 64 - phase - rx_latency) & STAMP_MASK


def tx_stamp(local, tx_latency):
    """Stamp of a tx_start sampled at the edge with local time `local`."""
    return (local * 64 + tx_latency) & STAMP_MASK


def tx_capture_local(local, tx_latency):
    """Local time of the edge at which the TX network time is captured."""
    return (local + tx_latency // 64) & LOCAL_MASK


def classify_cycle(last_byte):
    """Local time of the cycle in which a received sync is classified and its timer started."""
    return last_byte + CLASSIFY_DELAY


def first_valid(request, root_sync=False):
    """Local time of the first tx_valid cycle of a root sync request or a released relay or retry."""
    return request + (ROOT_SYNC_TO_VALID if root_sync else RELEASE_TO_VALID)


def tx_time(captured_air, tx_latency):
    """TX time from the network time (48.16) of the capture edge."""
    return (captured_air + (tx_latency % 64) * 1024) & AIR_MASK


def inserted_time(tx_time_air, hop_comp):
    """Time field sent on air."""
    return (tx_time_air + hop_comp * 1024) & AIR_MASK


def inserted_correction(incoming, hop_comp):
    """Correction field sent on air, incoming is 0 at the root."""
    return (incoming + hop_comp * 1024) & CORR_MASK


def phase_word(edge_fs, detect_fs, tick_fs):
    """Phase word p for a detection at detect_fs sampled by the edge at edge_fs.

    p rounds (edge - detect) to 1/64 tick and saturates at 63, so a detection
    within 1/128 tick after the previous edge is reported as p = 63.
    """
    if edge_fs < detect_fs or edge_fs - detect_fs >= tick_fs:
        raise ValueError("edge must be the first at or after the detection")
    word = (2 * 64 * (edge_fs - detect_fs) + tick_fs) // (2 * tick_fs)
    return min(int(word), 63)


def first_edge_at_or_after(t_fs, first_edge_fs, tick_fs):
    """Index and time of the first edge at or after t_fs of a clock whose edge 0 is first_edge_fs."""
    index = max(0, -((first_edge_fs - t_fs) // tick_fs))
    return index, first_edge_fs + index * tick_fs


def signed(value, bits):
    """Two's complement value of a bits-wide field."""
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def modular_diff(a, b, bits=LOCAL_BITS):
    """Signed a - b over a wrapping field."""
    return signed(a - b, bits)
