"""Channel-aware radio and air model for the TSCH harness.

Each node's radio takes TX bytes from cty_tsch (or from the TSU through it),
puts the SFD on air TX_LEAD or TX_LEAD_CCA of the sending node's clock
periods after valid rose, sends one byte per BYTE_TICKS periods, and gives
tx_start or cca_abort. The air delivers the SFD strobe and the bytes to every
other node whose receiver is on and on the same channel at the SFD, after
that node's RX latency. Times are in fs of simulation time; one tick of
ideal network time is 12.5 ns.

Radio(node)
    lead, lead_cca: true leads in the node's clock periods from the cycle in
    which valid rose to the SFD on air. cca_time: periods from the rise to
    the CCA decision. start_delay: periods from the rise to tx_start.
    byte_periods: air time of one byte in the node's periods.
    busy_next(count): the next count CCAs find the channel busy.
    abort_with_start: a busy CCA also gives tx_start, in the cycle of its
    cca_abort.
    stall: None, or stall(edge) true to hold ready low in that cycle.
    attempts: list of TxAttempt. errors: protocol errors seen.
Air
    frames: every AirFrame that went on air. loss[(a, b)]: probability;
    drop_next(a, b), corrupt_next(a, b, byte_index, bit): one-shot faults.
    inject(rx, psdu, channel, sfd_fs, forced=False): a frame from a virtual
    sender; forced delivers it whatever the receiver's rx_on and channel.
    wait_frame(tx=None): the next frame whose SFD goes on air.
TsuSource(node)
    offer(air_bytes): raises tsu_tsch_tx_valid with the PHR first.
    offers: list of TsuOffer with the edges of grant, start, abort and end.
"""

import random
from dataclasses import dataclass, field

from cocotb.triggers import Event, SimTimeoutError, with_timeout

from dv.model.crc import fcs_ok

TICK_FS = 12_500_000


@dataclass
class AirFrame:
    tx: int | None
    channel: int
    sfd_fs: int
    byte_fs: int
    data: bytearray = field(default_factory=bytearray)
    taken_fs: list = field(default_factory=list)
    cca: bool = False
    owner: str = "block"
    end_fs: int | None = None
    truncated: bool = False
    receivers: list = field(default_factory=list)

    @property
    def length(self):
        return self.data[0] & 0x7F if self.data else 0

    @property
    def psdu(self):
        return bytes(self.data[1:])

    def sfd_ticks(self):
        """SFD instant in ideal ticks, as a float."""
        return self.sfd_fs / TICK_FS

    def fcs_good(self):
        return not self.truncated and len(self.data) == 1 + self.length and fcs_ok(self.psdu)


@dataclass
class TxAttempt:
    rise_edge: int
    cca: bool
    channel: int
    busy: bool = False
    start_edge: int | None = None
    abort_edge: int | None = None
    end_edge: int | None = None
    frame: AirFrame | None = None
    bytes_taken: int = 0
    late_bytes: int = 0
    done: bool = False
    end_edge_expected: int | None = None


class Radio:
    """One node's radio on the TX side, and its receiver state."""

    def __init__(self, node):
        self.node = node
        self.lead = 200
        self.lead_cca = 300
        self.cca_time = 150
        self.start_delay = 40
        self.byte_periods = 8
        self.busy_count = 0
        self.abort_with_start = False
        self.stall = None
        self.attempts = []
        self.errors = []
        self.attempt = None
        self.previous_valid = 0
        self.driven = (0, 0, 0)

        # receiver state as last sampled
        self.rx_on = 0
        self.channel = 0

    def busy_next(self, count=1):
        self.busy_count += count

    def reset(self):
        self.attempt = None
        self.previous_valid = 0
        self.driven = (0, 0, 0)

    def _error(self, text):
        message = f"node {self.node.index}: radio: {text}"
        self.errors.append(message)
        self.node.log.error(message)

    def drive(self, edge):
        """Inputs of the cycle that ends at edge."""
        ready = start = abort = 0
        attempt = self.attempt
        if attempt is not None and not attempt.done:
            offset = edge - attempt.rise_edge
            if attempt.busy:
                abort = int(offset == self.cca_time)
                start = abort if self.abort_with_start else 0
            else:
                start = int(offset == self.start_delay)
                frame = attempt.frame
                due = frame.sfd_fs + (attempt.bytes_taken * self.byte_periods - 2) * self.node.tick_fs
                complete = frame.data and len(frame.data) == 1 + frame.length
                ready = int(not complete and self.node.edge_time(edge) >= due)
                if ready and self.stall is not None and self.stall(edge):
                    ready = 0
        dut, i = self.node.dut, self.node.index
        if (ready, start, abort) != self.driven:
            dut.radio_tsch_tx_ready[i].value = ready
            dut.radio_tsch_tx_start[i].value = start
            dut.radio_tsch_cca_abort[i].value = abort
            self.driven = (ready, start, abort)

    def sample(self, edge, valid, data, cca, channel, rx_on):
        """Outputs of the cycle that ends at edge."""
        node, env = self.node, self.node.env
        ready, start, abort = self.driven
        if valid and rx_on:
            self._error(f"edge {edge}: rx_on and tx_valid high together")
        attempt = self.attempt

        # check a held frame and its strobes
        if attempt is not None and not attempt.done:
            if valid and channel != attempt.channel:
                self._error(f"edge {edge}: channel changed while valid was high")
            if valid and cca != attempt.cca:
                self._error(f"edge {edge}: tx_cca changed while valid was high")
            if abort:
                attempt.abort_edge = edge
            if start:
                attempt.start_edge = edge
            if not valid:
                attempt.done, attempt.end_edge = True, edge
                frame = attempt.frame
                if attempt.busy:
                    if attempt.abort_edge is None:
                        self._error(f"edge {edge}: valid fell before the cca_abort")
                    elif edge != attempt.abort_edge + 1:
                        self._error(f"edge {edge}: valid fell {edge - attempt.abort_edge} cycles after "
                                    "cca_abort, not in the next cycle")
                elif frame is not None and (not frame.data or len(frame.data) < 1 + frame.length):
                    frame.truncated = True
                    frame.end_fs = node.edge_time(edge)
                    self._error(f"edge {edge}: valid fell after {len(frame.data)} bytes of a frame")
                    env.air.end(frame)
                self.attempt = None
                attempt = None
            elif attempt.busy and attempt.abort_edge is not None and edge > attempt.abort_edge + 1:
                self._error(f"edge {edge}: valid still high after cca_abort")
            elif not attempt.busy and attempt.end_edge_expected is not None:
                if edge == attempt.end_edge_expected + 1:
                    self._error(f"edge {edge}: valid high in the cycle after the last byte")
            elif ready and not attempt.busy:
                frame = attempt.frame
                now = node.edge_time(edge)
                limit = frame.sfd_fs + (len(frame.data) + 1) * self.byte_periods * node.tick_fs
                if now > limit:
                    attempt.late_bytes += 1
                frame.data.append(data)
                frame.taken_fs.append(now)
                attempt.bytes_taken += 1
                env.air.byte_taken(frame, len(frame.data) - 1)
                if len(frame.data) == 1 + frame.length:
                    attempt.end_edge_expected = edge
                    frame.end_fs = frame.sfd_fs + len(frame.data) * self.byte_periods * node.tick_fs
                    env.air.end(frame)

        # start an attempt at the rise of valid
        if valid and not self.previous_valid and attempt is None:
            lead = self.lead_cca if cca else self.lead
            attempt = TxAttempt(edge, bool(cca), channel)
            rise_fs = node.edge_time(edge - 1)
            if cca and (self.busy_count or env.air.channel_busy(channel, rise_fs, node.index)):
                attempt.busy = True
                if self.busy_count:
                    self.busy_count -= 1
            else:
                owner = "tsu" if node.tsu_owns() else "block"
                attempt.frame = AirFrame(node.index, channel, rise_fs + lead * node.tick_fs,
                                         self.byte_periods * node.tick_fs, cca=bool(cca), owner=owner)
                env.air.launch(attempt.frame)
            self.attempt = attempt
            self.attempts.append(attempt)
            node.log.info("node %d: TX valid rose at edge %d (cca %d, channel %d%s)", node.index, edge,
                          cca, channel, ", CCA busy" if attempt.busy else "")
        self.previous_valid = valid
        self.rx_on, self.channel = rx_on, channel


class Air:
    """Frames on air between the nodes' radios, with channels, loss and corruption."""

    def __init__(self, env):
        self.env = env
        self.frames = []
        self.loss = {}
        self.one_shot_drop = set()
        self.one_shot_corrupt = {}
        self.rng = random.Random(env.seed + 11)
        self.waiters = []
        self.deliveries = []

    def drop_next(self, tx, rx):
        self.one_shot_drop.add((tx, rx))

    def corrupt_next(self, tx, rx, byte_index, bit=0):
        self.one_shot_corrupt[(tx, rx)] = (byte_index, bit)

    def channel_busy(self, channel, t_fs, own):
        for frame in self.frames:
            if frame.tx != own and frame.channel == channel and frame.sfd_fs <= t_fs \
                    and (frame.end_fs is None or frame.end_fs > t_fs):
                return True
        return False

    def launch(self, frame):
        """A frame whose SFD will go on air at frame.sfd_fs."""
        self.frames.append(frame)
        for node in self.env.nodes:
            if node.index == frame.tx:
                continue
            key = (frame.tx, node.index)
            if key in self.one_shot_drop:
                self.one_shot_drop.discard(key)
                continue
            if self.rng.random() < self.loss.get(key, 0.0):
                continue
            corrupt = self.one_shot_corrupt.pop(key, None)
            node.rx.arrival(frame, corrupt)
        for waiter in list(self.waiters):
            tx, event, found = waiter
            if tx is None or tx == frame.tx:
                self.waiters.remove(waiter)
                found.append(frame)
                event.set()

    def inject(self, rx, psdu, channel, sfd_fs, byte_periods=None, forced=False):
        """Deliver a frame from a virtual sender to node rx."""
        node = self.env.nodes[rx]
        byte_fs = (byte_periods or node.radio.byte_periods) * TICK_FS
        frame = AirFrame(None, channel, sfd_fs, byte_fs, bytearray([len(psdu) & 0x7F]) + bytearray(psdu),
                         owner="virtual")
        frame.taken_fs = [sfd_fs] * len(frame.data)
        frame.end_fs = sfd_fs + len(frame.data) * byte_fs
        self.frames.append(frame)
        node.rx.arrival(frame, None, forced)
        return frame

    def byte_taken(self, frame, index):
        for node in self.env.nodes:
            node.rx.byte_ready(frame, index)

    def end(self, frame):
        for node in self.env.nodes:
            node.rx.frame_ended(frame)

    async def wait_frame(self, tx=None, timeout_ticks=40_000):
        """Next frame that goes on air (from node tx), or AssertionError after timeout_ticks."""
        event, found = Event(), []
        waiter = (tx, event, found)
        self.waiters.append(waiter)
        try:
            await with_timeout(event.wait(), timeout_ticks * TICK_FS, "fs")
        except SimTimeoutError:
            self.waiters.remove(waiter)
            raise AssertionError(f"no frame from node {tx} on air within {timeout_ticks} ticks") from None
        return found[0]


@dataclass
class Reception:
    frame: AirFrame
    corrupt: tuple | None
    sfd_edge: int
    next_byte: int = 0
    accepted: bool = False
    sfd_driven: bool = False
    strobes: list = field(default_factory=list)
    forced: bool = False


class RxDriver:
    """Drives a node's radio RX inputs from frames on air."""

    def __init__(self, node):
        self.node = node
        self.pending = []
        self.current = None
        self.received = []
        self.ignored = []
        self.driven = (0, 0, 0, 0)
        self.sync_frame_edges = set()
        self.sync_frame_driven = 0

    def reset(self):
        self.current = None
        self.pending = []

    def arrival(self, frame, corrupt, forced=False):
        node = self.node
        detect_fs = frame.sfd_fs + node.rx_latency_true * node.tick_fs
        edge = node.first_edge_at_or_after(detect_fs)
        self.pending.append(Reception(frame, corrupt, edge, forced=forced))

    def byte_ready(self, frame, index):
        pass

    def frame_ended(self, frame):
        pass

    def _byte_edge(self, reception, index):
        frame, node = reception.frame, self.node
        if index >= len(frame.data):
            return None
        due = frame.sfd_fs + node.rx_latency_true * node.tick_fs + (index + 1) * frame.byte_fs
        taken = frame.taken_fs[index] + node.rx_latency_true * node.tick_fs
        return node.first_edge_at_or_after(max(due, taken))

    def drive(self, edge):
        sfd = valid = phr = data = 0
        radio = self.node.radio

        # take an SFD that arrives now if the receiver listens on its channel
        for reception in list(self.pending):
            if reception.sfd_edge <= edge:
                self.pending.remove(reception)
                if reception.sfd_edge < edge:
                    continue
                listening = reception.forced or (radio.rx_on and radio.channel == reception.frame.channel)
                if not listening or self.current is not None or self.node.in_reset:
                    self.ignored.append(reception)
                    continue
                reception.accepted, sfd = True, 1
                self.current = reception
                self.node.log.info("node %d: SFD from %s at edge %d (channel %d)", self.node.index,
                                   reception.frame.tx, edge, reception.frame.channel)
                reception.sfd_edge = edge

        # stream the bytes of the frame in reception
        current = self.current
        if current is not None and not sfd:
            byte_edge = self._byte_edge(current, current.next_byte)
            frame = current.frame
            if byte_edge is not None and byte_edge <= edge:
                index = current.next_byte
                data = frame.data[index]
                if current.corrupt and current.corrupt[0] == index:
                    data ^= 1 << current.corrupt[1]
                valid, phr = 1, int(index == 0)
                current.strobes.append((edge, data))
                current.next_byte += 1
                total = 1 + (frame.data[0] & 0x7F)
                if current.next_byte >= total or (frame.truncated and current.next_byte >= len(frame.data)):
                    self.received.append(current)
                    self.current = None
                    self.node.rx_done(current, edge)
            elif frame.truncated and current.next_byte >= len(frame.data):
                self.received.append(current)
                self.current = None

        dut, i = self.node.dut, self.node.index
        values = (sfd, valid, phr, data)
        if values != self.driven:
            dut.radio_tsch_sfd[i].value = sfd
            dut.radio_tsch_rx_valid[i].value = valid
            dut.radio_tsch_rx_phr[i].value = phr
            dut.radio_tsch_rx_data[i].value = data
            self.driven = values
        strobe = int(edge in self.sync_frame_edges)
        if strobe:
            self.sync_frame_edges.discard(edge)
        if strobe != self.sync_frame_driven:
            dut.tb_sync_frame[i].value = strobe
            self.sync_frame_driven = strobe


@dataclass
class TsuOffer:
    data: bytes
    offer_edge: int | None = None
    taken: int = 0
    start_edge: int | None = None
    abort_edge: int | None = None
    end_edge: int | None = None
    first_ready_edge: int | None = None


class TsuSource:
    """The TSU's TX port as cty_tsch sees it."""

    def __init__(self, node):
        self.node = node
        self.offers = []
        self.current = None
        self.driven = (0, 0)
        self.done_event = None

    def reset(self):
        self.current = None

    def offer(self, air_bytes):
        if self.current is not None:
            raise AssertionError(f"node {self.node.index}: TSU frame offered while one is held")
        self.current = TsuOffer(bytes(air_bytes))
        self.offers.append(self.current)
        self.done_event = Event()
        return self.current

    async def wait_done(self):
        if self.current is not None:
            await self.done_event.wait()
        return self.offers[-1]

    def drive(self, edge):
        offer = self.current
        valid = data = 0
        if offer is not None:
            valid, data = 1, offer.data[offer.taken]
            if offer.offer_edge is None:
                offer.offer_edge = edge
        dut, i = self.node.dut, self.node.index
        if (valid, data) != self.driven:
            dut.tsu_tsch_tx_valid[i].value = valid
            dut.tsu_tsch_tx_data[i].value = data
            self.driven = (valid, data)

    def sample(self, edge, ready, start, abort):
        offer = self.current
        if offer is None:
            if start or abort:
                self.node.log.info("node %d: TSU strobe with no frame held at edge %d", self.node.index, edge)
            return
        if not self.driven[0]:
            return
        if ready and offer.first_ready_edge is None:
            offer.first_ready_edge = edge
        if start and offer.start_edge is None:
            offer.start_edge = edge
        if abort:
            offer.abort_edge = edge
            offer.end_edge = edge
            self._finish()
            return
        if ready:
            offer.taken += 1
            if offer.taken == len(offer.data):
                offer.end_edge = edge
                self._finish()

    def _finish(self):
        self.current = None
        self.node.log.info("node %d: TSU frame %s at edge %d", self.node.index,
                           "refused" if self.offers[-1].abort_edge is not None else "sent",
                           self.offers[-1].end_edge)
        self.done_event.set()
