"""cocotb tests of cty_tsch_rx: MAC header parsing, filter, ACK decision and RX buffers."""

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from model.crc import fcs_bytes

# Cycles from the SFD strobe, or from the last byte, to the port events
SFD_EVENT = 2
END_EVENT = 2
EVENT_REGS = 3
PARTIAL_WORD = 2
META_WORDS = (6, 10, 14, 18)
FULL = 19
# The sync-frame strobe of the TSU comes this long after the last byte
SYNC_FRAME_DELAY = 2

NUM_BUF = 7
NUM_NBR = 8
BUF_BASE = 256
BUF_WORDS = 32
META_BASE = 480
NT_MASK = (1 << 48) - 1

TYPE_BEACON, TYPE_DATA, TYPE_ACK, TYPE_COMMAND = 0, 1, 2, 3
MODE_NONE, MODE_RESERVED, MODE_SHORT, MODE_EXT = 0, 1, 2, 3
IE_TIME_CORRECTION = 0x1E
IE_HT1, IE_HT2 = 0x7E, 0x7F

# PAN ID presence of version 2 frames (IEEE 802.15.4-2015, table 7-2):
# (dst mode, src mode, PAN ID compression) -> (dst PAN present, src PAN present)
PAN_TABLE_2015 = {
    ("none", "none", 0): (False, False),
    ("none", "none", 1): (True, False),
    ("short", "none", 0): (True, False),
    ("ext", "none", 0): (True, False),
    ("short", "none", 1): (False, False),
    ("ext", "none", 1): (False, False),
    ("none", "short", 0): (False, True),
    ("none", "ext", 0): (False, True),
    ("none", "short", 1): (False, False),
    ("none", "ext", 1): (False, False),
    ("ext", "ext", 0): (True, False),
    ("ext", "ext", 1): (False, False),
    ("short", "short", 0): (True, True),
    ("short", "ext", 0): (True, True),
    ("ext", "short", 0): (True, True),
    ("short", "ext", 1): (True, False),
    ("ext", "short", 1): (True, False),
    ("short", "short", 1): (True, False),
}
MODE_NAME = {MODE_NONE: "none", MODE_SHORT: "short", MODE_EXT: "ext"}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass
class Config:
    pan_id: int = 0x1234
    short_addr: int = 0x0042
    ext_addr: int = 0x0011_2233_4455_6677
    promiscuous: bool = False
    rx_latency: int = 0
    scan: bool = False
    slotframe: int = 0
    channel: int = 5
    asn: int = 0x12_3456_789A
    running: bool = True

    def recorded_asn(self):
        return self.asn if self.running else 0


@dataclass
class Frame:
    """One MAC frame as its sender builds it; the decision is read from these fields."""

    ftype: int = TYPE_DATA
    version: int = 2
    dsn: int = 0
    ar: bool = False
    security: bool = False
    pending: bool = False
    dsn_suppress: bool = False
    pan_compress: bool = True
    dst_mode: int = MODE_SHORT
    dst_pan: int = 0x1234
    dst_addr: int = 0x0042
    src_mode: int = MODE_SHORT
    src_pan: int = 0x1234
    src_addr: int = 0x0007
    # Auxiliary security header, given as (level, key id mode, counter suppressed)
    sec: tuple = (5, 1, False)
    sec_counter: bytes = bytes([0x10, 0x20, 0x30, 0x40])
    ies: list = field(default_factory=list)
    payload: bytes = b""
    # Keep only this many MAC bytes, to cut a header short
    cut: int = None
    corrupt: bool = False

    def pan_presence(self):
        dst, src = self.dst_mode in (MODE_SHORT, MODE_EXT), self.src_mode in (MODE_SHORT, MODE_EXT)
        if self.version < 2:
            return dst, src and not self.pan_compress
        key = (MODE_NAME.get(self.dst_mode, "none"), MODE_NAME.get(self.src_mode, "none"),
               int(self.pan_compress))
        return PAN_TABLE_2015[key]

    def has_dsn(self):
        return not (self.version == 2 and self.dsn_suppress)

    def ie_list(self):
        return self.version == 2 and bool(self.ies)

    def mac(self):
        fc = (self.ftype & 7) | self.security << 3 | self.pending << 4 | self.ar << 5
        fc |= self.pan_compress << 6 | (self.version == 2 and self.dsn_suppress) << 8
        fc |= self.ie_list() << 9 | self.dst_mode << 10 | self.version << 12 | self.src_mode << 14
        out = bytearray(fc.to_bytes(2, "little"))
        if self.has_dsn():
            out.append(self.dsn & 0xFF)
        dst_pan, src_pan = self.pan_presence()
        if dst_pan:
            out += self.dst_pan.to_bytes(2, "little")
        if self.dst_mode in (MODE_SHORT, MODE_EXT):
            out += self.dst_addr.to_bytes(2 if self.dst_mode == MODE_SHORT else 8, "little")
        if src_pan:
            out += self.src_pan.to_bytes(2, "little")
        if self.src_mode in (MODE_SHORT, MODE_EXT):
            out += self.src_addr.to_bytes(2 if self.src_mode == MODE_SHORT else 8, "little")
        if self.security:
            level, key_mode, no_counter = self.sec
            out.append(level | key_mode << 3 | (no_counter and self.version == 2) << 5)
            if not (no_counter and self.version == 2):
                out += self.sec_counter
            out += bytes(range(0xA0, 0xA0 + [0, 1, 5, 9][key_mode]))
        if self.ie_list():
            for element, content in self.ies:
                descriptor = len(content) | element << 7
                out += descriptor.to_bytes(2, "little") + bytes(content)
        out += self.payload
        return bytes(out[:self.cut]) if self.cut is not None else bytes(out)

    def psdu(self):
        mac = self.mac()
        fcs = bytearray(fcs_bytes(mac))
        if self.corrupt:
            fcs[0] ^= 0x5A
        return mac + bytes(fcs)

    def header_len(self):
        """MAC bytes up to the end of the addressing fields."""
        n = 2 + self.has_dsn()
        dst_pan, src_pan = self.pan_presence()
        n += 2 * dst_pan + 2 * src_pan
        n += {MODE_SHORT: 2, MODE_EXT: 8}.get(self.dst_mode, 0)
        n += {MODE_SHORT: 2, MODE_EXT: 8}.get(self.src_mode, 0)
        return n

    def time_correction(self):
        """(seen, nack, corr) of the first Time Correction IE of an unsecured ACK."""
        if self.cut is not None or not self.ie_list() or self.security:
            return False, False, 0
        for element, content in self.ies:
            if element in (IE_HT1, IE_HT2):
                break
            if element == IE_TIME_CORRECTION and len(content) == 2:
                word = int.from_bytes(bytes(content), "little")
                return True, bool(word >> 15), signed(word & 0xFFF, 12)
        return False, False, 0


def time_correction_ie(corr_us, nack=False):
    word = (corr_us & 0xFFF) | (nack << 15)
    return (IE_TIME_CORRECTION, list(word.to_bytes(2, "little")))


def classify(frame, cfg, good):
    """Filter and ACK rules of the specification, from the sender's fields."""
    header_ok = (frame.cut is None or frame.cut >= frame.header_len()) and len(frame.mac()) >= 2
    header_ok = header_ok and frame.dst_mode != MODE_RESERVED and frame.src_mode != MODE_RESERVED
    header_ok = header_ok and frame.version != 3
    dst_pan, _ = frame.pan_presence() if frame.dst_mode != MODE_RESERVED and \
        frame.src_mode != MODE_RESERVED else (False, False)
    pan_ok = not dst_pan or frame.dst_pan in (cfg.pan_id, 0xFFFF)
    if frame.dst_mode == MODE_EXT:
        unicast = frame.dst_addr == cfg.ext_addr
    elif frame.dst_mode == MODE_SHORT:
        unicast = frame.dst_addr == cfg.short_addr and cfg.short_addr < 0xFFFE
    else:
        unicast = False
    broadcast = frame.dst_mode == MODE_SHORT and frame.dst_addr == 0xFFFF
    addr_ok = frame.dst_mode == MODE_NONE or unicast or broadcast
    filter_ok = header_ok and pan_ok and addr_ok
    data_cmd = frame.ftype in (TYPE_DATA, TYPE_COMMAND)
    keep = good and (cfg.promiscuous or (filter_ok and (data_cmd or frame.ftype == TYPE_BEACON)))
    ack_needed = (good and filter_ok and data_cmd and frame.ar and unicast and frame.has_dsn()
                  and frame.src_mode in (MODE_SHORT, MODE_EXT) and not cfg.scan)
    ack_frame = good and header_ok and frame.ftype == TYPE_ACK and frame.version == 2 and frame.has_dsn()
    consumed = header_ok and frame.ftype == TYPE_ACK
    return dict(keep=keep, ack_needed=ack_needed, ack_frame=ack_frame, consumed=consumed)


@dataclass
class Sent:
    """A frame on the RX port and the cycles of its strobes and bytes."""

    frame: Frame
    psdu: bytes
    sfd: int
    phr: int = None
    phr_len: int = None
    bytes_at: list = field(default_factory=list)
    sync_frame: bool = False


class RxBench:
    """Clock, reset, per-cycle driver and monitor around cty_tsch_rx_tb."""

    OUTPUTS = ("ev_sfd", "ev_sfd_time", "ev_phr_len", "ev_end", "ev_good", "ev_ack_frame", "ev_ack_dsn",
               "ev_ack_nack", "ev_ack_corr", "ev_ack_needed", "ev_req_dsn", "ev_req_dst_ext",
               "ev_req_dst", "ev_req_nack", "ev_req_corr_zero", "record_valid", "record_index",
               "record_dsn", "mem_valid", "mem_addr", "mem_data", "full", "ev_ready", "ev_overflow", "ev_drop",
               "network_time", "ram_read_data", "query_valid")

    def __init__(self, dut, cfg=None, seed=1):
        self.dut = dut
        self.cfg = cfg or Config()
        self.rng = random.Random(seed)
        self.cycle = 0
        self.inputs = {}
        self.log = {}
        self.sent = []
        self.host = []
        self.advance = lambda: 1

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.apply_config()
        for name in ("release_mask", "sync_frame", "sfd", "rx_valid", "rx_phr", "rx_data", "nbr_write",
                     "nbr_index", "nbr_key", "nbr_valid", "ram_read_addr"):
            getattr(self.dut, name).value = 0
        self.dut.nt_advance.value = 1
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 3)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)
        self.base = 0
        cocotb.start_soon(self._loop())

    def apply_config(self):
        cfg, dut = self.cfg, self.dut
        dut.cfg_pan_id.value = cfg.pan_id
        dut.cfg_short_addr.value = cfg.short_addr
        dut.cfg_ext_addr.value = cfg.ext_addr
        dut.cfg_promiscuous.value = int(cfg.promiscuous)
        dut.cfg_rx_latency.value = cfg.rx_latency
        dut.context_scan.value = int(cfg.scan)
        dut.context_slotframe.value = cfg.slotframe
        dut.context_channel.value = cfg.channel
        dut.asn.value = cfg.asn
        dut.slot_running.value = int(cfg.running)

    async def _loop(self):
        while True:
            inputs = self.inputs.pop(self.cycle, {})
            for name in ("sfd", "rx_valid", "rx_phr", "rx_data", "sync_frame", "release_mask", "nbr_write",
                         "nbr_index", "nbr_key", "nbr_valid"):
                getattr(self.dut, name).value = inputs.get(name, 0)
            if "ram_read_addr" in inputs:
                self.dut.ram_read_addr.value = inputs["ram_read_addr"]
            self.dut.nt_advance.value = self.advance()
            await ReadOnly()
            self.log[self.cycle] = {name: int(getattr(self.dut, name).value) for name in self.OUTPUTS}
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    def put(self, cycle, **values):
        slot = self.inputs.setdefault(cycle, {})
        for name, value in values.items():
            assert name not in slot or slot[name] == value or name == "release_mask", \
                f"input {name} driven twice in cycle {cycle}"
            slot[name] = slot.get(name, 0) | value if name == "release_mask" else value

    def send(self, frame, at, gap=0, phr_delay=1, psdu=None, count=None, sync_frame=False, phr=True):
        """Schedule a frame with its SFD at cycle at; gap is a number or a callable per byte.

        count limits the PSDU bytes sent, and phr=False sends the SFD alone.
        """
        psdu = frame.psdu() if psdu is None else psdu
        sent = Sent(frame, psdu, at, sync_frame=sync_frame)
        self.put(at, sfd=1)
        self.sent.append(sent)
        if not phr:
            return sent
        cycle = at + phr_delay
        sent.phr, sent.phr_len = cycle, len(psdu) & 0x7F
        self.put(cycle, rx_valid=1, rx_phr=1, rx_data=len(psdu) & 0x7F)
        for byte in psdu[:count]:
            cycle += 1 + (gap() if callable(gap) else gap)
            self.put(cycle, rx_valid=1, rx_data=byte)
            sent.bytes_at.append(cycle)
        if sync_frame:
            self.put(cycle + SYNC_FRAME_DELAY, sync_frame=1)
        return sent

    def release(self, cycle, buffer):
        self.put(cycle, release_mask=1 << buffer)
        self.host.append(("release", cycle, buffer))

    def neighbor(self, cycle, index, key, valid=True):
        self.put(cycle, nbr_write=1, nbr_index=index, nbr_key=key, nbr_valid=int(valid))
        self.host.append(("nbr", cycle, index, key, valid))

    async def run_until(self, cycle):
        while self.cycle <= cycle:
            await FallingEdge(self.dut.clk)

    async def read_ram(self, addresses):
        """Read RAM words through the harness read port, one per cycle."""
        start = self.cycle + 2
        for offset, address in enumerate(addresses):
            self.put(start + offset, ram_read_addr=address)
        await self.run_until(start + len(addresses))
        return [self.log[start + offset]["ram_read_data"] for offset in range(len(addresses))]


class RxModel:
    """Cycle rules of the RX unit, replayed over the schedule of a test."""

    def __init__(self, bench, first=0):
        self.bench = bench
        self.cfg = bench.cfg
        self.first = first
        self.expect = {}
        self.delivered = []
        self.table_ops = []
        self.frames = []
        self.counts = dict(frames=0, good=0, delivered=0, overflow=0, dropped=0, ack=0, nack=0, duplicate=0,
                           ack_frame=0, cut=0, sync=0)

    def at(self, cycle, **values):
        slot = self.expect.setdefault(cycle, {})
        for name, value in values.items():
            assert name not in slot, f"model: {name} twice in cycle {cycle}"
            slot[name] = value

    def table(self, cycle):
        """Neighbor table as the queue holds it in cycle."""
        entries = [dict(key=0, valid=False, rv=False, dsn=0) for _ in range(NUM_NBR)]
        ops = [op for op in self.bench.host if op[0] == "nbr"] + self.table_ops
        for op in sorted(ops, key=lambda op: (op[1], op[0] == "nbr")):
            if op[1] >= cycle:
                continue
            if op[0] == "nbr":
                entries[op[2]].update(key=op[3], valid=op[4], rv=False)
            else:
                entries[op[2]].update(rv=True, dsn=op[3])
        return entries

    def lookup(self, cycle, key, dsn):
        for index, entry in enumerate(self.table(cycle)):
            if entry["valid"] and entry["key"] == key:
                return True, index, entry["rv"] and entry["dsn"] == dsn
        return False, 0, False

    def full_in(self, cycle):
        mask = 0
        for buffer in range(NUM_BUF):
            fills = [d["full"] for d in self.delivered if d["buffer"] == buffer and d["full"] <= cycle]
            if not fills:
                continue
            last = max(fills)
            released = [op[1] for op in self.bench.host
                        if op[0] == "release" and op[2] == buffer and last <= op[1] < cycle]
            if not released:
                mask |= 1 << buffer
        return mask

    def run(self):
        bench, cfg = self.bench, self.cfg
        log = bench.log
        sent = sorted((s for s in bench.sent if s.sfd >= self.first), key=lambda s: s.sfd)
        writer_free = self.first
        for number, frame in enumerate(sent):
            following = sent[number + 1].sfd if number + 1 < len(sent) else None
            self.at(frame.sfd + SFD_EVENT, ev_sfd=1,
                    ev_sfd_time=(log[frame.sfd]["network_time"] - cfg.rx_latency) & NT_MASK)
            length = frame.phr_len or 0
            if frame.phr is None or (following is not None and frame.phr >= following):
                if following is None:
                    continue
                end, kind = following, "cut"
            elif length < 2:
                end, kind = frame.phr, "short"
            elif len(frame.bytes_at) >= length and (following is None or frame.bytes_at[length - 1] <= following):
                end, kind = frame.bytes_at[length - 1], "done"
            elif following is not None:
                end, kind = following, "cut"
            else:
                continue
            good = kind == "done" and not frame.frame.corrupt
            mac_len = length - 2
            # The PHR takes the writer and the lowest free buffer
            allocated = (kind != "short" and frame.phr is not None and length >= 2 and frame.phr >= writer_free
                         and (following is None or frame.phr != following))
            buffer = None
            if allocated:
                full = self.full_in(frame.phr)
                free = [b for b in range(NUM_BUF) if not full >> b & 1]
                allocated = bool(free)
                buffer = free[0] if free else None
            if allocated:
                mac = frame.psdu[:max(mac_len, 0)]
                for index, cycle in enumerate(frame.bytes_at[:min(mac_len, len(frame.bytes_at))]):
                    if cycle > end:
                        break
                    if index % 4 == 3 and not (kind == "cut" and cycle == end):
                        word = int.from_bytes(mac[index - 3:index + 1], "little")
                        self.at(cycle + 1, mem_addr=BUF_BASE + BUF_WORDS * buffer + index // 4,
                                mem_data=(word, 0xFFFF_FFFF))
                if kind == "done" and mac_len % 4:
                    tail = mac[mac_len - mac_len % 4:]
                    self.at(end + PARTIAL_WORD, mem_addr=BUF_BASE + BUF_WORDS * buffer + mac_len // 4,
                            mem_data=(int.from_bytes(tail, "little"), (1 << 8 * len(tail)) - 1))
            decision = classify(frame.frame, cfg, good)
            duplicate = False
            if decision["ack_needed"]:
                key = frame.frame.src_addr & 0xFFFF
                _, _, duplicate = self.lookup(end + 1, key, frame.frame.dsn)
            writable = allocated and kind == "done"
            sync = frame.sync_frame and good
            keep, ack_needed = decision["keep"], decision["ack_needed"]
            deliver = keep and not duplicate and writable and not sync
            overflow = keep and not duplicate and not writable and not sync
            nack = ack_needed and not sync and not duplicate and not writable
            drop = (not good or (not keep and not decision["consumed"])) and not sync
            end_event = dict(ev_end=1, ev_good=int(good), ev_ack_frame=int(decision["ack_frame"]),
                             ev_ack_needed=int(ack_needed), ev_req_nack=int(nack))
            if good:
                end_event["ev_phr_len"] = length
            if decision["ack_frame"]:
                seen, tc_nack, corr = frame.frame.time_correction()
                end_event.update(ev_ack_dsn=frame.frame.dsn, ev_ack_nack=int(seen and tc_nack),
                                 ev_ack_corr=corr & 0xFFF)
            if ack_needed:
                ext = frame.frame.src_mode == MODE_EXT
                end_event.update(ev_req_dsn=frame.frame.dsn, ev_req_dst_ext=int(ext),
                                 ev_req_dst=frame.frame.src_addr, ev_req_corr_zero=1)
            self.at(end + END_EVENT, **end_event)
            self.frames.append((end, kind, frame.frame, decision, good))
            for name, hit in (("frames", True), ("good", good), ("delivered", deliver), ("overflow", overflow),
                              ("dropped", drop), ("ack", ack_needed), ("nack", nack), ("duplicate", duplicate),
                              ("ack_frame", decision["ack_frame"]), ("cut", kind == "cut"), ("sync", sync)):
                self.counts[name] += int(bool(hit))
            if ack_needed and not duplicate and writable and not sync:
                known, index, _ = self.lookup(end + 2, frame.frame.src_addr & 0xFFFF, frame.frame.dsn)
                if known:
                    self.at(end + 2, record_valid=1, record_index=index, record_dsn=frame.frame.dsn)
                    self.table_ops.append(("record", end + 2, index, frame.frame.dsn))
            if overflow or drop:
                self.at(end + EVENT_REGS, ev_overflow=int(overflow), ev_drop=int(drop))
            if deliver:
                sfd_time = (log[frame.sfd]["network_time"] - cfg.rx_latency) & NT_MASK
                meta = [mac_len | ack_needed << 7 | cfg.slotframe << 9 | cfg.channel << 10 | cfg.scan << 14,
                        cfg.recorded_asn() & 0xFFFF_FFFF, (cfg.recorded_asn() >> 32) | (sfd_time >> 32) << 16,
                        sfd_time & 0xFFFF_FFFF]
                for word, offset in enumerate(META_WORDS):
                    self.at(end + offset, mem_addr=META_BASE + 4 * buffer + word, mem_data=(meta[word], 0xFFFF_FFFF))
                self.at(end + FULL, ev_ready=1)
                self.delivered.append(dict(sent=frame, buffer=buffer, full=end + FULL, ack=ack_needed,
                                           sfd_time=(log[frame.sfd]["network_time"] - cfg.rx_latency)
                                           & NT_MASK))
            if allocated:
                if kind == "cut":
                    writer_free = end + 1
                elif deliver:
                    writer_free = end + FULL
                else:
                    writer_free = end + 3

    def check(self, last):
        """Compare every cycle of the log from first to last with the model."""
        errors = []
        strobes = ("ev_sfd", "ev_end", "ev_ack_needed", "ev_ack_frame", "record_valid", "ev_ready",
                   "ev_overflow", "ev_drop", "mem_valid")
        for cycle in range(self.first, last + 1):
            got = self.bench.log[cycle]
            want = self.expect.get(cycle, {})
            for name in strobes:
                expected = 1 if name == "mem_valid" and "mem_addr" in want else want.get(name, 0)
                if got[name] != expected:
                    errors.append(f"cycle {cycle}: {name} {got[name]}, expected {expected}")
            for name, value in want.items():
                if name == "mem_data":
                    value, mask = value
                    if got[name] & mask != value:
                        errors.append(f"cycle {cycle}: mem_data {got[name]:#010x}, expected {value:#010x}"
                                      f" under {mask:#010x}")
                elif name not in strobes and got[name] != value:
                    errors.append(f"cycle {cycle}: {name} {got[name]:#x}, expected {value:#x}")
            full = self.full_in(cycle)
            if got["full"] != full:
                errors.append(f"cycle {cycle}: full {got['full']:#04x}, expected {full:#04x}")
        if errors:
            first = int(errors[0].split()[1].rstrip(":"))
            for end, kind, frame, decision, good in self.frames:
                if first - FULL - 2 <= end <= first:
                    cocotb.log.error("frame ending in %d (%s, good %d): %s %s", end, kind, good, frame, decision)
        assert not errors, "\n".join(errors[:20])

    async def check_buffers(self):
        """Read each delivered frame that is still held and compare its bytes and metadata."""
        latest = {}
        held = self.full_in(self.bench.cycle)
        for delivery in self.delivered:
            if held >> delivery["buffer"] & 1:
                latest[delivery["buffer"]] = delivery
        for buffer, delivery in sorted(latest.items()):
            sent = delivery["sent"]
            mac = sent.psdu[:-2]
            words = await self.bench.read_ram([BUF_BASE + BUF_WORDS * buffer + w for w in range((len(mac) + 3) // 4)]
                                              + [META_BASE + 4 * buffer + w for w in range(4)])
            data = b"".join(word.to_bytes(4, "little") for word in words[:-4])[:len(mac)]
            assert data == mac, f"buffer {buffer}: {data.hex()} != {mac.hex()}"
            cfg = self.cfg
            meta0 = len(mac) | delivery["ack"] << 7 | cfg.slotframe << 9 | cfg.channel << 10 | cfg.scan << 14
            sfd_time = delivery["sfd_time"]
            asn = cfg.recorded_asn()
            want = [meta0, asn & 0xFFFF_FFFF, (asn >> 32) | (sfd_time >> 32) << 16,
                    sfd_time & 0xFFFF_FFFF]
            assert words[-4:] == want, f"buffer {buffer} metadata {[hex(w) for w in words[-4:]]} != " \
                f"{[hex(w) for w in want]}"
            cocotb.log.info("buffer %d holds %d bytes, metadata matches", buffer, len(mac))


async def settle(bench, model):
    """Run past the last frame, then check every cycle and every held buffer."""
    ends = [s.bytes_at[-1] if s.bytes_at else (s.phr or s.sfd) for s in bench.sent]
    last = max(ends + [max(bench.inputs, default=0)])
    await bench.run_until(last + FULL + 4)
    model.run()
    model.check(last + FULL + 2)
    cocotb.log.info("checked cycles %d to %d: %s", model.first, last + FULL + 2,
                    ", ".join(f"{name} {count}" for name, count in model.counts.items()))
    await model.check_buffers()


def data_frame(**fields):
    frame = Frame(payload=bytes(range(10)))
    for name, value in fields.items():
        setattr(frame, name, value)
    return frame


@cocotb.test()
async def header_variants(dut):
    """Every addressing mode, PAN ID compression row and frame version is parsed and filtered."""
    bench = RxBench(dut)
    await bench.start()
    cfg = bench.cfg
    at = bench.cycle + 5
    count = 0
    for version in (0, 1, 2):
        for dst_mode in (MODE_NONE, MODE_SHORT, MODE_EXT):
            for src_mode in (MODE_NONE, MODE_SHORT, MODE_EXT):
                for compress in (False, True):
                    dst_addr = cfg.short_addr if dst_mode == MODE_SHORT else cfg.ext_addr
                    frame = data_frame(version=version, dst_mode=dst_mode, src_mode=src_mode,
                                       pan_compress=compress, dst_addr=dst_addr, src_addr=0x0102_0304_0506_0708
                                       if src_mode == MODE_EXT else 0x0009, payload=bytes([count] * (count % 9)))
                    sent = bench.send(frame, at)
                    bench.release(sent.bytes_at[-1] + FULL + 1, 0)
                    at = sent.bytes_at[-1] + FULL + 4
                    count += 1
    model = RxModel(bench)
    await settle(bench, model)
    dut._log.info("%d header variants checked", count)


@cocotb.test()
async def address_filter(dut):
    """Own, broadcast and foreign PAN IDs and addresses, beacons, ACKs and reserved values."""
    bench = RxBench(dut)
    await bench.start()
    cfg = bench.cfg
    cases = [
        data_frame(),
        data_frame(dst_addr=0xFFFF),
        data_frame(dst_addr=0x0043),
        data_frame(pan_compress=False, dst_pan=0xFFFF, src_pan=0x9999),
        data_frame(pan_compress=False, dst_pan=0x4321),
        data_frame(dst_mode=MODE_EXT, dst_addr=cfg.ext_addr ^ (1 << 60)),
        data_frame(dst_mode=MODE_EXT, dst_addr=cfg.ext_addr),
        data_frame(ftype=TYPE_BEACON, dst_mode=MODE_NONE, pan_compress=False),
        data_frame(ftype=TYPE_COMMAND, ar=True),
        data_frame(ftype=5),
        data_frame(ftype=TYPE_ACK, dst_mode=MODE_SHORT, src_mode=MODE_NONE),
        data_frame(version=3),
        data_frame(dst_mode=MODE_RESERVED),
        data_frame(corrupt=True),
        data_frame(cut=4),
        data_frame(cut=0),
        data_frame(ar=True, dst_addr=0xFFFF),
        data_frame(ar=True, src_mode=MODE_NONE),
        data_frame(ar=True, dsn_suppress=True),
    ]
    at = bench.cycle + 5
    for frame in cases:
        sent = bench.send(frame, at, gap=1)
        bench.release(sent.bytes_at[-1] + FULL + 1, 0)
        at = sent.bytes_at[-1] + FULL + 4
    model = RxModel(bench)
    await settle(bench, model)


@cocotb.test()
async def promiscuous_and_scan(dut):
    """PROMISCUOUS keeps every good frame; scan mode delivers with no ACK."""
    cfg = Config(promiscuous=True)
    bench = RxBench(dut, cfg)
    await bench.start()
    frames = [data_frame(dst_addr=0x0999, ar=True), data_frame(ftype=TYPE_ACK, dst_mode=MODE_NONE,
              src_mode=MODE_NONE), data_frame(ftype=6), data_frame(corrupt=True), data_frame(ar=True)]
    at = bench.cycle + 5
    for frame in frames:
        sent = bench.send(frame, at)
        at = sent.bytes_at[-1] + FULL + 4
    model = RxModel(bench)
    await settle(bench, model)

    for buffer in range(NUM_BUF):
        bench.release(bench.cycle + 1, buffer)
    cfg.promiscuous, cfg.scan, cfg.channel, cfg.slotframe, cfg.running = False, True, 9, 1, False
    await bench.run_until(bench.cycle + 3)
    bench.apply_config()
    model = RxModel(bench, first=bench.cycle + 2)
    bench.sent = []
    sent = bench.send(data_frame(ar=True, dsn=3), bench.cycle + 4)
    bench.send(data_frame(ftype=TYPE_BEACON, dst_mode=MODE_NONE, pan_compress=False),
               sent.bytes_at[-1] + FULL + 4)
    await settle(bench, model)


@cocotb.test()
async def enhanced_ack(dut):
    """Received Enhanced ACKs give DSN, NACK and the signed time correction."""
    bench = RxBench(dut)
    await bench.start()
    cfg = bench.cfg
    cases = [
        dict(ies=[time_correction_ie(-5)]),
        dict(ies=[time_correction_ie(5), time_correction_ie(-7, nack=True)]),
        dict(ies=[time_correction_ie(2047, nack=True)]),
        dict(ies=[time_correction_ie(-2048)]),
        dict(ies=[]),
        dict(ies=[(0x1A, [1, 2, 3]), time_correction_ie(100), (IE_HT1, [])]),
        dict(ies=[(0x22, []), time_correction_ie(-1, nack=True)]),
        dict(ies=[(IE_HT2, []), time_correction_ie(77)]),
        dict(ies=[(IE_TIME_CORRECTION, [1, 2, 3])]),
        dict(ies=[time_correction_ie(33)], security=True, sec=(5, 2, False)),
        dict(ies=[time_correction_ie(-33)], security=True, sec=(5, 0, True)),
        dict(ies=[time_correction_ie(12)], security=True, sec=(7, 3, False)),
        # Security level 2 and a frame counter that read as a Time Correction IE
        dict(ies=[time_correction_ie(12)], security=True, sec=(2, 0, False),
             sec_counter=bytes([0x0F, 0x05, 0x80, 0x00])),
        dict(ies=[time_correction_ie(9)], dst_mode=MODE_EXT, dst_addr=cfg.ext_addr),
        dict(ies=[time_correction_ie(9)], dst_addr=0x0777),
        dict(ies=[time_correction_ie(9)], version=1),
        dict(ies=[time_correction_ie(9)], dsn_suppress=True),
        dict(ies=[time_correction_ie(9)], corrupt=True),
    ]
    at = bench.cycle + 5
    for number, fields in enumerate(cases):
        frame = Frame(ftype=TYPE_ACK, dsn=0x80 + number, src_mode=MODE_NONE, pan_compress=True)
        for name, value in fields.items():
            setattr(frame, name, value)
        sent = bench.send(frame, at)
        at = sent.bytes_at[-1] + 8
    model = RxModel(bench)
    await settle(bench, model)


@cocotb.test()
async def duplicate_record(dut):
    """A delivered acknowledged frame records its DSN; a repeat is ACKed and not delivered."""
    bench = RxBench(dut)
    await bench.start()
    at = bench.cycle + 2
    bench.neighbor(at, 2, 0x0007)
    bench.neighbor(at + 1, 5, 0x0607)
    at += 5
    plan = [
        (data_frame(ar=True, dsn=10), None),
        (data_frame(ar=True, dsn=10), None),
        (data_frame(ar=True, dsn=11), None),
        (data_frame(ar=False, dsn=11), None),
        (data_frame(ar=True, dsn=11, src_mode=MODE_EXT, src_addr=0x0102_0304_0506_0607), None),
        (data_frame(ar=True, dsn=11, src_mode=MODE_EXT, src_addr=0x0102_0304_0506_0607), None),
        (data_frame(ar=True, dsn=12, src_addr=0x0031), None),
        (data_frame(ar=True, dsn=11), "rewrite"),
        (data_frame(ar=True, dsn=11), None),
        (data_frame(ar=True, dsn=12, dst_addr=0xFFFF), None),
        (data_frame(ar=True, dsn=255), None),
        (data_frame(ar=True, dsn=0), None),
        (data_frame(ar=True, dsn=0), "sync"),
        (data_frame(ar=True, dsn=1), "sync"),
        (data_frame(ar=True, dsn=1), None),
    ]
    for frame, action in plan:
        if action == "rewrite":
            bench.neighbor(at - 2, 2, 0x0007)
        sent = bench.send(frame, at, sync_frame=action == "sync")
        for buffer in range(NUM_BUF):
            bench.release(sent.bytes_at[-1] + FULL + 1, buffer)
        at = sent.bytes_at[-1] + FULL + 4
    model = RxModel(bench)
    await settle(bench, model)


@cocotb.test()
async def neighbor_write_in_decision(dut):
    """A host write of the sender's entry in each cycle around the decision."""
    bench = RxBench(dut)
    await bench.start()
    at = bench.cycle + 5
    for offset in range(-2, 4):
        bench.neighbor(at, 3, 0x0007)
        sent = bench.send(data_frame(ar=True, dsn=40), at + 4)
        last = sent.bytes_at[-1]
        bench.neighbor(last + offset, 3, 0x0007)
        second = bench.send(data_frame(ar=True, dsn=40), last + FULL + 4)
        for buffer in range(NUM_BUF):
            bench.release(second.bytes_at[-1] + FULL + 1, buffer)
        at = second.bytes_at[-1] + FULL + 4
    model = RxModel(bench)
    await settle(bench, model)


@cocotb.test()
async def buffers_full(dut):
    """Seven buffers fill in order, the eighth frame is NACKed, and releases free them."""
    bench = RxBench(dut)
    await bench.start()
    bench.neighbor(bench.cycle + 1, 0, 0x0007)
    at = bench.cycle + 5
    for number in range(NUM_BUF + 2):
        sent = bench.send(data_frame(ar=True, dsn=number, payload=bytes([number]) * (number * 13 % 40)), at)
        at = sent.bytes_at[-1] + FULL + 4
    # A sync frame that needs an ACK while every buffer is full
    synced = bench.send(data_frame(ar=True, dsn=20), at, sync_frame=True)
    at = synced.bytes_at[-1] + FULL + 4
    bench.release(at, 3)
    bench.release(at, 5)
    refill = bench.send(data_frame(ar=True, dsn=8), at + 2)
    last_free = bench.send(data_frame(ar=True, dsn=30), refill.bytes_at[-1] + FULL + 4)
    # Release during a frame that found no free buffer at its PHR
    none_free = bench.send(data_frame(ar=True, dsn=31), last_free.bytes_at[-1] + FULL + 4)
    bench.release(none_free.phr + 3, 0)
    bench.release(none_free.bytes_at[-1] + 30, 1)
    bench.send(data_frame(ar=True, dsn=32), none_free.bytes_at[-1] + 31)
    model = RxModel(bench)
    await settle(bench, model)


@cocotb.test()
async def truncation_and_spacing(dut):
    """SFDs that cut frames, short PHRs, and frames closer than the writer allows."""
    bench = RxBench(dut)
    await bench.start()
    at = bench.cycle + 5
    # A frame cut in its header, then one cut in its payload
    first = bench.send(data_frame(), at, count=3)
    second = bench.send(data_frame(payload=bytes(40)), first.bytes_at[-1] + 1, count=12)
    # The cutting SFD arrives with a byte of the cut frame
    third = bench.send(data_frame(), second.bytes_at[-1])
    # An SFD without a PHR, cut by an SFD with a PHR length of 1
    fourth = bench.send(data_frame(), third.bytes_at[-1] + 30, phr=False)
    fifth = bench.send(data_frame(), fourth.sfd + 3, psdu=b"\x00", count=0)
    # A PHR length of 0, whose empty CRC is zero
    empty = bench.send(data_frame(), fifth.phr + 10, psdu=b"", count=0)
    # The next SFD in the cycle of the last byte, then two cycles after it
    sixth = bench.send(data_frame(), empty.phr + 20)
    seventh = bench.send(data_frame(payload=b"\x55" * 7), sixth.bytes_at[-1])
    eighth = bench.send(data_frame(ar=True), seventh.bytes_at[-1] + 2)
    # Spacing after a delivered frame: one PHR a cycle too early, one just in time
    ninth = bench.send(data_frame(), eighth.bytes_at[-1] + FULL + 4)
    tenth = bench.send(data_frame(), ninth.bytes_at[-1] + FULL - 2)
    eleventh = bench.send(data_frame(), tenth.bytes_at[-1] + FULL - 1)
    for buffer in range(NUM_BUF):
        bench.release(eleventh.bytes_at[-1] + FULL + 1, buffer)
    # Spacing after a dropped frame: a PHR two and three cycles after it
    twelfth = bench.send(data_frame(corrupt=True), eleventh.bytes_at[-1] + FULL + 6)
    thirteenth = bench.send(data_frame(), twelfth.bytes_at[-1] + 1)
    fourteenth = bench.send(data_frame(corrupt=True), thirteenth.bytes_at[-1] + FULL + 6)
    bench.send(data_frame(), fourteenth.bytes_at[-1] + 2)
    model = RxModel(bench)
    await settle(bench, model)


@cocotb.test()
async def sync_frame_report(dut):
    """A frame the TSU reports as a sync frame is not delivered and raises nothing."""
    bench = RxBench(dut)
    await bench.start()
    at = bench.cycle + 5
    for sync in (True, False, True):
        sent = bench.send(data_frame(dst_addr=0xFFFF, payload=bytes(range(30))), at, sync_frame=sync)
        at = sent.bytes_at[-1] + FULL + 4
    sent = bench.send(data_frame(dst_addr=0x0999), at, sync_frame=True)
    model = RxModel(bench)
    await settle(bench, model)


@cocotb.test()
async def random_traffic(dut):
    """Random frames, pacing, time advance and host releases against the model."""
    seed = int(cocotb.RANDOM_SEED)
    cfg = Config(rx_latency=37)
    bench = RxBench(dut, cfg, seed)
    rng = bench.rng
    bench.advance = lambda: rng.choice((0, 1, 1, 2))
    await bench.start()
    at = bench.cycle + 5
    for index in range(4):
        bench.neighbor(at + index, index, rng.choice((0x0007, 0x0008, 0x0031, 0x0102)))
    at += 10
    for number in range(150):
        frame = Frame(ftype=rng.choice((TYPE_DATA, TYPE_DATA, TYPE_COMMAND, TYPE_BEACON, TYPE_ACK)),
                      version=rng.choice((0, 1, 2, 2)), dsn=rng.randrange(4), ar=rng.random() < 0.6,
                      pan_compress=rng.random() < 0.6, dst_mode=rng.choice((MODE_SHORT, MODE_SHORT, MODE_EXT,
                                                                             MODE_NONE)),
                      src_mode=rng.choice((MODE_SHORT, MODE_EXT, MODE_NONE)),
                      dst_pan=rng.choice((cfg.pan_id, 0xFFFF, 0x0BAD)), corrupt=rng.random() < 0.1,
                      payload=bytes(rng.randrange(256) for _ in range(rng.randrange(0, 60))))
        frame.dst_addr = {MODE_SHORT: rng.choice((cfg.short_addr, cfg.short_addr, 0xFFFF, 0x0003)),
                          MODE_EXT: rng.choice((cfg.ext_addr, cfg.ext_addr, 0x0707))}.get(frame.dst_mode, 0)
        frame.src_addr = rng.choice((0x0007, 0x0008, 0x0031, 0x0102))
        if frame.src_mode == MODE_EXT:
            frame.src_addr |= rng.randrange(1 << 48) << 16
        if frame.version == 2 and rng.random() < 0.4:
            frame.ies = [time_correction_ie(rng.randrange(-2048, 2048), rng.random() < 0.5)]
        pace = rng.choice((0, 0, 1, 3))
        count = rng.randrange(len(frame.psdu())) if rng.random() < 0.1 else None
        sent = bench.send(frame, at, gap=(lambda: rng.choice((0, pace))), phr_delay=rng.choice((1, 1, 2)),
                          count=count, sync_frame=count is None and not frame.corrupt and rng.random() < 0.05)
        if rng.random() < 0.4:
            bench.release((sent.bytes_at or [sent.phr])[-1] + rng.randrange(0, 60), rng.randrange(NUM_BUF))
        if count is not None:
            at = (sent.bytes_at or [sent.phr])[-1] + rng.choice((1, 2, 5))
            continue
        at = sent.bytes_at[-1] + rng.choice((1, 3, 10, 25, 40))
    model = RxModel(bench)
    await settle(bench, model)
    dut._log.info("random traffic with seed %d: %d frames, %d delivered", seed, len(bench.sent),
                  len(model.delivered))


@cocotb.test()
async def reset_mid_frame(dut):
    """Reset in the middle of a frame and of a buffer write, then a frame in the first cycles after."""
    bench = RxBench(dut)
    await bench.start()
    sent = bench.send(data_frame(payload=bytes(range(20))), bench.cycle + 4)
    await bench.run_until(sent.bytes_at[-1] + 8)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    for name in ("ev_end", "ev_ready", "mem_valid", "full", "query_valid", "record_valid"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    first = bench.cycle + 1
    bench.sent = []
    bench.host = []
    bench.inputs = {}
    sent = bench.send(data_frame(payload=bytes(range(9))), first)
    model = RxModel(bench, first=first)
    await settle(bench, model)
