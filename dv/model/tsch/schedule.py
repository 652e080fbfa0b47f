"""Slot timing, slotframe walkers and channel hopping of Clarity-TSCH."""

from dataclasses import dataclass, field

NT_MASK = (1 << 48) - 1
ASN_MASK = (1 << 40) - 1
NBR_ANY = 15


@dataclass(frozen=True)
class Link:
    timeslot: int
    channel_offset: int = 0
    tx: bool = False
    rx: bool = False
    shared: bool = False
    sync: bool = False
    neighbor: int = NBR_ANY

    def word(self):
        return (self.timeslot & 0xFFFF | (self.channel_offset & 0xF) << 16 | self.tx << 20
                | self.rx << 21 | self.shared << 22 | self.sync << 23 | (self.neighbor & 0xF) << 24)

    @classmethod
    def from_word(cls, word):
        return cls(word & 0xFFFF, word >> 16 & 0xF, bool(word >> 20 & 1), bool(word >> 21 & 1),
                   bool(word >> 22 & 1), bool(word >> 23 & 1), word >> 24 & 0xF)


@dataclass
class Template:
    """Timeslot template in microseconds, with the time units."""

    us_ticks: int = 80
    byte_ticks: int = 2560
    prefetch: int = 200
    tx_offset: int = 2120
    rx_offset: int = 1020
    rx_ack_delay: int = 800
    tx_ack_delay: int = 1000
    rx_wait: int = 2200
    ack_wait: int = 400
    max_ack: int = 2400
    max_tx: int = 4256
    length: int = 10000
    tx_lead: int = 0
    tx_lead_cca: int = 0
    rx_latency: int = 0

    REGISTER_NAMES = {
        "us_ticks": "US_TICKS", "byte_ticks": "BYTE_TICKS", "prefetch": "PREFETCH",
        "tx_offset": "TS_TX_OFFSET", "rx_offset": "TS_RX_OFFSET", "rx_ack_delay": "TS_RX_ACK_DELAY",
        "tx_ack_delay": "TS_TX_ACK_DELAY", "rx_wait": "TS_RX_WAIT", "ack_wait": "TS_ACK_WAIT",
        "max_ack": "TS_MAX_ACK", "max_tx": "TS_MAX_TX", "length": "TS_LENGTH",
        "tx_lead": "TX_LEAD", "tx_lead_cca": "TX_LEAD_CCA", "rx_latency": "RX_LATENCY",
    }

    def registers(self):
        return {reg: getattr(self, name) for name, reg in self.REGISTER_NAMES.items()}

    @property
    def slot_ticks(self):
        return self.us_ticks * self.length

    def slot_start(self, start_time, start_asn, asn):
        return (start_time + (asn - start_asn) * self.slot_ticks) & NT_MASK

    def prefetch_instant(self, slot_start):
        """Prefetch instant in the slot that starts at slot_start."""
        return (slot_start + self.slot_ticks - self.us_ticks * self.prefetch) & NT_MASK

    def tx_sfd(self, slot_start):
        return (slot_start + self.us_ticks * self.tx_offset) & NT_MASK

    def tx_valid(self, slot_start, cca=False):
        return (self.tx_sfd(slot_start) - (self.tx_lead_cca if cca else self.tx_lead)) & NT_MASK

    def frame_end(self, sfd, phr_length):
        return (sfd + self.byte_ticks * (phr_length + 1)) & NT_MASK

    def rx_open(self, slot_start):
        return (slot_start + self.us_ticks * self.rx_offset) & NT_MASK

    def rx_close(self, slot_start):
        return (slot_start + self.us_ticks * (self.rx_offset + self.rx_wait)) & NT_MASK

    def ack_open(self, end):
        return (end + self.us_ticks * self.rx_ack_delay) & NT_MASK

    def ack_close(self, end):
        return (end + self.us_ticks * (self.rx_ack_delay + self.ack_wait)) & NT_MASK

    def ack_sfd(self, rx_end):
        return (rx_end + self.us_ticks * self.tx_ack_delay) & NT_MASK

    def host_constraints(self, radio_delay=0):
        """Lines of the integration guide's host constraints that this template breaks."""
        u, b = self.us_ticks, self.byte_ticks
        lead = max(self.tx_lead, self.tx_lead_cca)
        checks = {
            "US_TICKS and BYTE_TICKS at least 1": u >= 1 and b >= 1,
            "prefetch of at least 64 ticks": u * self.prefetch >= 64,
            "walk time of at least 512 ticks": u * (self.length - self.prefetch) >= 512,
            "TX offset covers the lead": u * self.tx_offset >= lead + 64,
            "RX offset of at least 64 ticks": u * self.rx_offset >= 64,
            "TX ACK delay covers the decision": u * self.tx_ack_delay >= self.tx_lead + 64 + radio_delay,
            "RX ACK delay of at least 64 ticks": u * self.rx_ack_delay >= 64,
            "maximum frame and ACK window fit": u * (self.tx_offset + self.rx_ack_delay + self.ack_wait
                                                     + self.max_ack) + 128 * b <= self.slot_ticks,
            "latest maximum frame and its ACK fit": u * (self.rx_offset + self.rx_wait + self.tx_ack_delay)
            + 146 * b <= self.slot_ticks,
        }
        return [name for name, ok in checks.items() if not ok]


def reached(network_time, instant):
    """An instant is reached when (NT - I) mod 2^48 is below 2^47."""
    return ((network_time - instant) & NT_MASK) < 1 << 47


def signed48(value):
    value &= NT_MASK
    return value - (1 << 48) if value >= 1 << 47 else value


def channel_of(asn, hop_list, hop_len, channel_offset):
    return hop_list[(asn % hop_len + channel_offset) % hop_len]


class ScheduleError(Exception):
    pass


@dataclass
class Walker:
    """One slotframe's walker over its active bank, pointer and counter as the specification gives."""

    size: int
    links: list
    start_index: int = 0
    hop_len: int = 1
    error: str | None = None
    counter: int = 0
    pointer: int = 0
    walked: list = field(default_factory=list)

    def _check(self, link, counter):
        if link.timeslot < counter:
            return f"link at offset {link.timeslot} below counter {counter}"
        if link.timeslot >= self.size:
            return f"link at offset {link.timeslot} not below SIZE {self.size}"
        if link.channel_offset >= self.hop_len:
            return f"channel offset {link.channel_offset} not below L {self.hop_len}"
        if 8 <= link.neighbor <= 14:
            return f"neighbor index {link.neighbor}"
        return None

    def start(self, asn):
        """Set up at the slot with this ASN; checks the start index."""
        if self.size == 0:
            self.error = "SIZE 0"
            return
        counter = asn % self.size
        index, count = self.start_index, len(self.links)
        if index > count:
            self.error = f"start index {index} above the link count {count}"
            return
        if index > 0:
            before = Link.from_word(self.links[index - 1])
            problem = self._check_range(before)
            if problem or before.timeslot >= counter:
                self.error = problem or f"start index {index}: link {index - 1} not below {counter}"
                return
        if index < count:
            at = Link.from_word(self.links[index])
            problem = self._check_range(at)
            if problem or at.timeslot < counter:
                self.error = problem or f"start index {index}: link {index} below {counter}"
                return
        self.counter, self.pointer = counter, index

    def _check_range(self, link):
        if link.timeslot >= self.size:
            return f"link at offset {link.timeslot} not below SIZE {self.size}"
        if link.channel_offset >= self.hop_len:
            return f"channel offset {link.channel_offset} not below L {self.hop_len}"
        if 8 <= link.neighbor <= 14:
            return f"neighbor index {link.neighbor}"
        return None

    def walk(self):
        """Candidates (links) of the slot whose counter is self.counter; then advance it."""
        if self.error:
            return []
        counter, found = self.counter, []
        while self.pointer < len(self.links):
            link = Link.from_word(self.links[self.pointer])
            problem = self._check(link, counter)
            if problem:
                self.error = problem
                return []
            if link.timeslot != counter:
                break
            if len(found) == 2:
                self.error = f"third link at offset {counter}"
                return []
            found.append(link)
            self.pointer += 1
        if counter == self.size - 1:
            self.pointer = 0
        self.counter = (counter + 1) % self.size
        return found


@dataclass
class Slotframes:
    """The walkers of both slotframes from a start, ASN by ASN, with no host change in between."""

    walkers: dict
    hop_list: list
    hop_len: int
    asn: int = 0

    @classmethod
    def start(cls, start_asn, frames, hop_list, hop_len):
        """frames: {handle: (size, link words, start index)} of the enabled slotframes."""
        walkers = {}
        for handle, (size, links, start_index) in sorted(frames.items()):
            walker = Walker(size, list(links), start_index, hop_len)
            if not 1 <= hop_len <= 16:
                walker.error = f"L {hop_len}"
            else:
                walker.start(start_asn)
            walkers[handle] = walker
        return cls(walkers, list(hop_list), hop_len, start_asn)

    def next_slot(self):
        """(asn, [(handle, link, channel)]) of the next slot in order."""
        asn = self.asn
        candidates = []
        for handle, walker in sorted(self.walkers.items()):
            for link in walker.walk():
                candidates.append((handle, link, channel_of(asn, self.hop_list, self.hop_len,
                                                            link.channel_offset)))
        self.asn = (asn + 1) & ASN_MASK
        return asn, candidates
