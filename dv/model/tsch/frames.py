"""MAC frames as Clarity-TSCH parses, filters, builds and acknowledges them."""

from dataclasses import dataclass

from dv.model.crc import fcs_bytes, fcs_ok

BEACON, DATA, ACK, COMMAND = 0, 1, 2, 3
MODE_NONE, MODE_SHORT, MODE_EXT = 0, 2, 3
BROADCAST = 0xFFFF
TIME_CORRECTION_IE = 0x1E
CORRECTION_MIN, CORRECTION_MAX = -2048, 2047


@dataclass
class Header:
    frame_type: int
    security: bool
    pending: bool
    ar: bool
    pan_compression: bool
    sns: bool
    ie_present: bool
    dst_mode: int
    version: int
    src_mode: int
    dsn: int | None = None
    dst_pan: int | None = None
    dst_addr: bytes | None = None
    src_pan: int | None = None
    src_addr: bytes | None = None
    length: int = 0

    @property
    def dst_short(self):
        return int.from_bytes(self.dst_addr, "little") if self.dst_mode == MODE_SHORT else None

    def key(self):
        """Duplicate-test key: the source short address, or bits 15:0 of the extended one."""
        if self.src_addr is None:
            return None
        return int.from_bytes(self.src_addr[:2], "little")


def _addr_len(mode):
    return {MODE_NONE: 0, MODE_SHORT: 2, MODE_EXT: 8}.get(mode)


def pan_presence(version, dst_mode, src_mode, compression):
    """(destination PAN present, source PAN present) per the specification's tables."""
    dst, src = dst_mode != MODE_NONE, src_mode != MODE_NONE
    if version < 2:
        return dst, src and not compression
    if not dst and not src:
        return compression, False
    if dst and not src:
        return not compression, False
    if src and not dst:
        return False, not compression
    if dst_mode == MODE_EXT and src_mode == MODE_EXT:
        return not compression, False
    return True, not compression


def frame_control(frame_type, security=False, pending=False, ar=False, pan_compression=False,
                  sns=False, ie_present=False, dst_mode=MODE_NONE, version=0, src_mode=MODE_NONE):
    return (frame_type | security << 3 | pending << 4 | ar << 5 | pan_compression << 6
            | sns << 8 | ie_present << 9 | dst_mode << 10 | version << 12 | src_mode << 14)


def parse_header(body):
    """Header of a PSDU without FCS, or None when the frame is too short for it."""
    if len(body) < 2:
        return None
    fc = int.from_bytes(body[:2], "little")
    header = Header(
        frame_type=fc & 7, security=bool(fc >> 3 & 1), pending=bool(fc >> 4 & 1),
        ar=bool(fc >> 5 & 1), pan_compression=bool(fc >> 6 & 1), sns=bool(fc >> 8 & 1),
        ie_present=bool(fc >> 9 & 1), dst_mode=fc >> 10 & 3, version=fc >> 12 & 3,
        src_mode=fc >> 14 & 3)
    if header.version < 2:
        header.sns = header.ie_present = False
    position = 2
    if not header.sns:
        if len(body) < position + 1:
            return None
        header.dsn = body[position]
        position += 1
    dst_len, src_len = _addr_len(header.dst_mode), _addr_len(header.src_mode)
    if dst_len is None or src_len is None:
        return header
    dst_pan, src_pan = pan_presence(header.version, header.dst_mode, header.src_mode,
                                    header.pan_compression)
    for present, size, name in ((dst_pan, 2, "dst_pan"), (True, dst_len, "dst_addr"),
                                (src_pan, 2, "src_pan"), (True, src_len, "src_addr")):
        if not present or size == 0:
            continue
        if len(body) < position + size:
            return None
        chunk = bytes(body[position:position + size])
        setattr(header, name, int.from_bytes(chunk, "little") if size == 2 and "pan" in name else chunk)
        position += size
    header.length = position
    return header


@dataclass
class Filter:
    pan_id: int = 0
    short_addr: int = 0xFFFE
    ext_addr: int = 0
    promiscuous: bool = False


@dataclass
class Verdict:
    fcs_good: bool
    header: Header | None
    kept: bool
    needs_ack: bool


def _dst_ours(header, config, broadcast_ok):
    if header.dst_mode == MODE_SHORT:
        value = header.dst_short
        if value == BROADCAST:
            return broadcast_ok
        return config.short_addr not in (0xFFFE, 0xFFFF) and value == config.short_addr
    if header.dst_mode == MODE_EXT:
        return header.dst_addr == config.ext_addr.to_bytes(8, "little")
    return broadcast_ok


def verdict(psdu, config):
    """Filter verdict of a received PSDU (with FCS)."""
    good = fcs_ok(psdu)
    header = parse_header(psdu[:-2]) if good else None
    if not good:
        return Verdict(False, None, False, False)
    if header is None:
        return Verdict(True, None, config.promiscuous, False)
    valid_form = (header.frame_type in (BEACON, DATA, COMMAND) and header.version <= 2
                  and header.dst_mode != 1 and header.src_mode != 1)
    pan_ok = header.dst_pan is None or header.dst_pan in (config.pan_id, BROADCAST)
    kept = valid_form and pan_ok and _dst_ours(header, config, True)
    needs_ack = (header.frame_type in (DATA, COMMAND) and header.version <= 2 and header.ar
                 and header.dsn is not None and header.src_addr is not None and pan_ok
                 and header.dst_mode in (MODE_SHORT, MODE_EXT) and _dst_ours(header, config, False))
    return Verdict(True, header, kept or config.promiscuous, needs_ack)


def build_frame(frame_type=DATA, dsn=0, dst_pan=None, dst=None, src_pan=None, src=None, payload=b"",
                ar=False, version=1, security=False, pan_compression=None, sns=False, ie_present=False):
    """PSDU without FCS. dst and src are int short addresses or 8-byte extended addresses."""
    def mode(addr):
        if addr is None:
            return MODE_NONE
        return MODE_SHORT if isinstance(addr, int) else MODE_EXT

    dst_mode, src_mode = mode(dst), mode(src)
    if pan_compression is None:
        pan_compression = dst is not None and src is not None and (src_pan is None or src_pan == dst_pan)
    fc = frame_control(frame_type, security=security, ar=ar, pan_compression=pan_compression, sns=sns,
                       ie_present=ie_present, dst_mode=dst_mode, version=version, src_mode=src_mode)
    out = bytearray(fc.to_bytes(2, "little"))
    if not (version == 2 and sns):
        out.append(dsn & 0xFF)
    dst_pan_in, src_pan_in = pan_presence(version, dst_mode, src_mode, pan_compression)
    if dst_pan_in:
        out += (dst_pan if dst_pan is not None else 0xFFFF).to_bytes(2, "little")
    if dst is not None:
        out += dst.to_bytes(2, "little") if isinstance(dst, int) else bytes(dst)
    if src_pan_in:
        out += (src_pan if src_pan is not None else dst_pan or 0).to_bytes(2, "little")
    if src is not None:
        out += src.to_bytes(2, "little") if isinstance(src, int) else bytes(src)
    return bytes(out) + bytes(payload)


def with_fcs(body):
    return bytes(body) + fcs_bytes(body)


def air_bytes(psdu):
    """PHR and PSDU as the radio carries them."""
    return bytes([len(psdu) & 0x7F]) + bytes(psdu)


def time_correction(expected, actual, us_ticks):
    """Expected - actual in microseconds, rounded toward zero and saturated to 12 bits."""
    difference = (expected - actual) & ((1 << 48) - 1)
    if difference >= 1 << 47:
        difference -= 1 << 48
    quotient = abs(difference) // us_ticks
    quotient = quotient if difference >= 0 else -quotient
    return max(CORRECTION_MIN, min(CORRECTION_MAX, quotient))


def enhanced_ack(dsn, src_addr, correction, nack=False):
    """PSDU with FCS of the block's Enhanced ACK of a frame from src_addr (bytes as received)."""
    fc = 0x2A42 if len(src_addr) == 2 else 0x2E42
    content = (correction & 0xFFF) | int(nack) << 15
    body = fc.to_bytes(2, "little") + bytes([dsn & 0xFF]) + bytes(src_addr) + bytes([0x02, 0x0F]) \
        + content.to_bytes(2, "little")
    return with_fcs(body)


def ack_fields(psdu):
    """(correction, nack) from the header IEs of a received ACK PSDU with FCS."""
    header = parse_header(psdu[:-2])
    if header is None or header.frame_type != ACK or header.version != 2 or header.security \
            or not header.ie_present:
        return 0, False
    position, end = header.length, len(psdu) - 2
    while position + 2 <= end:
        descriptor = int.from_bytes(psdu[position:position + 2], "little")
        length, element, kind = descriptor & 0x7F, descriptor >> 7 & 0xFF, descriptor >> 15
        if kind == 1 or element in (0x7E, 0x7F):
            break
        content = psdu[position + 2:position + 2 + length]
        if element == TIME_CORRECTION_IE and length == 2 and len(content) == 2:
            value = int.from_bytes(content, "little")
            correction = value & 0xFFF
            correction = correction - 0x1000 if correction & 0x800 else correction
            return correction, bool(value >> 15)
        position += 2 + length
    return 0, False


def matching_ack(psdu, dsn):
    """True when a received PSDU with FCS is a matching ACK of a frame with this DSN."""
    if not fcs_ok(psdu):
        return False
    header = parse_header(psdu[:-2])
    return (header is not None and header.frame_type == ACK and header.version == 2
            and header.dsn is not None and header.dsn == dsn)


def host_air_bytes(buffer, length, asn_offset=0, asn=0):
    """PHR, PSDU and FCS of a host frame as the block sends it."""
    body = bytearray(buffer[:length])
    if asn_offset:
        body[asn_offset:asn_offset + 5] = (asn & ((1 << 40) - 1)).to_bytes(5, "little")
    return air_bytes(with_fcs(bytes(body)))
