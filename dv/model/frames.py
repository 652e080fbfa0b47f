"""Sync frames, the header template and the RX verdict.

A sync frame on air is the PHR (PSDU length), the MAC header, the 17-byte
sync payload and the FCS. `Template` mirrors TMPL0..3 and TMPL_CFG; `SyncFields` holds the payload fields; `build_sync_psdu` makes the
PSDU a node sends; `rx_verdict` decides what a node makes of a received
frame.
"""

from dataclasses import dataclass, field

from .crc import crc16, fcs_bytes, fcs_ok
from .regmap import field as register_field
from .regmap import place
from .timing import AIR_MASK, CORR_MASK

TEMPLATE_BYTES = 16
TEMPLATE_MIN_LEN = 3
MAC_SEQ_OFFSET = 2
PAYLOAD_BYTES = 17
FCS_BYTES = 2
SYNC_EXTRA_BYTES = PAYLOAD_BYTES + FCS_BYTES
PHR_LENGTH_MASK = 0x7F


@dataclass
class Template:
    """Header template as the registers hold it."""

    header: bytes = b""
    mask: int = 0
    length: int = 0
    src_offset: int = 0

    def padded(self):
        return bytes(self.header[:TEMPLATE_BYTES]).ljust(TEMPLATE_BYTES, b"\0")

    def valid(self):
        return TEMPLATE_MIN_LEN <= self.length <= TEMPLATE_BYTES

    def sync_length(self):
        """PHR length of a sync frame."""
        return self.length + SYNC_EXTRA_BYTES

    def register_words(self):
        """Values of TMPL0..TMPL3 and TMPL_CFG (mask, length and source offset)."""
        data = self.padded()
        words = [int.from_bytes(data[4 * k : 4 * k + 4], "little") for k in range(4)]
        config = place("TMPL_MASK", self.mask) | place("TMPL_LEN", self.length) | place("SRC_OFFSET", self.src_offset)
        return {
            "TMPL0": words[0],
            "TMPL1": words[1],
            "TMPL2": words[2],
            "TMPL3": words[3],
            "TMPL_CFG": config,
        }

    @classmethod
    def from_registers(cls, words, config):
        """Template held by TMPL0..TMPL3 words and a TMPL_CFG value."""
        data = b"".join(word.to_bytes(4, "little") for word in words)
        length = register_field(config, "TMPL_LEN")
        return cls(data[:length], register_field(config, "TMPL_MASK"), length,
                   register_field(config, "SRC_OFFSET"))

    def matches(self, header):
        data = self.padded()
        return all(
            header[i] == data[i]
            for i in range(self.length)
            if (self.mask >> i) & 1
        )

    @classmethod
    def default(cls, pan=0xCAFE, src=0x0001, dispatch=0x5C):
        """A nine-byte data-frame header: FCF, MAC seq, PAN, broadcast dest, source, dispatch."""
        header = bytes([0x41, 0x88, 0x00, pan & 0xFF, pan >> 8, 0xFF, 0xFF,
                        src & 0xFF, src >> 8, dispatch])
        # compare everything except the MAC sequence and the source address
        mask = ((1 << len(header)) - 1) & ~((1 << MAC_SEQ_OFFSET) | (0b11 << 7))
        return cls(header=header, mask=mask, length=len(header), src_offset=7)


@dataclass
class SyncFields:
    """Payload fields of a sync message."""

    root: int = 0
    seq: int = 0
    hop: int = 0
    time: int = 0
    corr: int = 0
    src: int = 0

    def payload(self):
        return (
            (self.root & 0xFFFF).to_bytes(2, "little")
            + (self.seq & 0xFFFF).to_bytes(2, "little")
            + bytes([self.hop & 0xFF])
            + (self.time & AIR_MASK).to_bytes(8, "little")
            + (self.corr & CORR_MASK).to_bytes(4, "little")
        )

    @classmethod
    def from_payload(cls, payload, src=0):
        return cls(
            root=int.from_bytes(payload[0:2], "little"),
            seq=int.from_bytes(payload[2:4], "little"),
            hop=payload[4],
            time=int.from_bytes(payload[5:13], "little"),
            corr=int.from_bytes(payload[13:17], "little"),
            src=src,
        )


def with_fcs(body):
    return bytes(body) + fcs_bytes(body)


def build_sync_psdu(template, fields):
    """PSDU of a sync frame as the TSU sends it: template with the MAC seq byte, payload, FCS."""
    header = bytearray(template.padded()[: template.length])
    header[MAC_SEQ_OFFSET] = fields.seq & 0xFF
    return with_fcs(bytes(header) + fields.payload())


def air_bytes(psdu, phr_bit7=0):
    """PHR followed by the PSDU."""
    return bytes([(len(psdu) & PHR_LENGTH_MASK) | (phr_bit7 << 7)]) + bytes(psdu)


@dataclass
class Verdict:
    """What the block makes of one received frame."""

    fcs_ok: bool
    is_sync: bool
    fields: SyncFields | None = None
    truncated: bool = False
    kind: str = ""


def rx_verdict(template, phr, received, hop_limit=8):
    """Verdict of a frame from its PHR byte and the PSDU bytes seen.

    `received` holds the bytes that arrived before the frame ended. Fewer
    than the PHR length means the frame was truncated by an SFD. A sync
    frame with hop at or above hop_limit is reported as a non-sync frame.
    """
    length = phr & PHR_LENGTH_MASK
    if length < 2:
        return Verdict(False, False, truncated=True, kind="short")
    if len(received) < length:
        return Verdict(False, False, truncated=True, kind="truncated")
    psdu = bytes(received[:length])
    if not fcs_ok(psdu):
        return Verdict(False, False, kind="fcs_error")
    if not template.valid() or length != template.sync_length():
        return Verdict(True, False, kind="other")
    header = psdu[: template.length]
    if not template.matches(header):
        return Verdict(True, False, kind="other")
    src = int.from_bytes(header[template.src_offset : template.src_offset + 2], "little")
    fields = SyncFields.from_payload(psdu[template.length : template.length + PAYLOAD_BYTES], src)
    if fields.hop >= hop_limit:
        return Verdict(True, False, fields, kind="hop_limit")
    return Verdict(True, True, fields, kind="sync")


def corrupt(psdu, byte_index, bit=0):
    """Copy of psdu with one bit flipped."""
    data = bytearray(psdu)
    data[byte_index] ^= 1 << bit
    return bytes(data)


__all__ = [
    "Template",
    "SyncFields",
    "Verdict",
    "build_sync_psdu",
    "air_bytes",
    "rx_verdict",
    "with_fcs",
    "corrupt",
    "crc16",
]
