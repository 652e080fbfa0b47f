"""CRC-16 of the 802.15.4 FCS.

Polynomial x^16 + x^12 + x^5 + 1, initial value 0, bits taken LSB first and
no final inversion. The FCS goes on air low byte first, so a frame with its
FCS appended has a residue of zero.
"""

POLY_REFLECTED = 0x8408


def crc16(data, crc=0):
    """Return the CRC-16 of an iterable of bytes, continuing from crc."""
    for byte in data:
        crc ^= byte & 0xFF
        for _ in range(8):
            crc = (crc >> 1) ^ POLY_REFLECTED if crc & 1 else crc >> 1
    return crc


def fcs_bytes(data):
    """Return the two FCS bytes of data, in the order they are sent."""
    crc = crc16(data)
    return bytes([crc & 0xFF, crc >> 8])


def fcs_ok(psdu):
    """Check a PSDU that ends with its FCS."""
    return len(psdu) >= 2 and crc16(psdu) == 0
