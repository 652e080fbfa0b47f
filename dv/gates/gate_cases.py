"""Gate-level tests of cty_tsu."""

from dataclasses import dataclass, field
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, Lock, ReadOnly, RisingEdge

from dv.model.crc import fcs_ok
from dv.model.frames import PAYLOAD_BYTES, SyncFields, Template, air_bytes, build_sync_psdu
from dv.model.regmap import REGISTERS, ROLE_FOLLOWER, field as register_field, irq_mask, place
from dv.model.timing import (
    AIR_MASK,
    inserted_correction,
    inserted_time,
    rx_stamp,
    signed,
    tx_stamp,
)

CLOCK_PS = 12_500
PROGRESS_CYCLES = 1000
TIMEOUT = {"timeout_time": 2, "timeout_unit": "ms"}

CONTROL_OUTPUTS = ("pready", "pslverr", "tsu_host_irq", "tsu_radio_tx_valid", "tsu_pin_pulse", "tsu_tsch_sync",
                   "tsu_tsch_step", "tsu_tsch_sync_frame")
DATA_OUTPUTS = ("prdata", "tsu_radio_tx_data", "tsu_tsch_network_time")
INPUTS = ("psel", "penable", "pwrite", "paddr", "pwdata", "radio_tsu_sfd", "radio_tsu_sfd_phase",
          "radio_tsu_rx_valid", "radio_tsu_rx_phr", "radio_tsu_rx_data", "radio_tsu_tx_ready",
          "radio_tsu_tx_start", "radio_tsu_cca_abort")

# Follower and root settings
NODE_ID = 0x40
ROOT_ID = 0x05
FIRST_SEQ = 7
RX_LATENCY = 130
TX_LATENCY = 200
HOP_COMP = 77
ROOT_HOP_COMP = 90
SYNC_PERIOD_UNITS = 20
ROOT_TIMEOUT_UNITS = 64
TIMER_UNIT = 256
BACKOFF_UNIT = 8
BACKOFF_EXP = 2
ROOT_PPM = 30
ROOT_START_TICKS = 0x0123_4567_89AB
FIT_DELAY = 4003
RELAY_WAIT = 8000
PHASES = (17, 45)

# Single-hop accuracy of the specification, 15 ns in 2^-16 tick
HOP_TOLERANCE = Fraction(15_000, CLOCK_PS) * (1 << 16)


def edge_now():
    """Index of the newest rising edge, edge 0 being at time 0."""
    return int(get_sim_time("ps")) // CLOCK_PS


def known(value):
    return all(bit in "01" for bit in str(value))


def unknown_bits(value):
    text = str(value)
    return [len(text) - 1 - i for i, bit in enumerate(text) if bit not in "01"]


@dataclass
class Attempt:
    first_edge: int
    start_edge: int | None = None
    taken: list = field(default_factory=list)

    def data(self):
        return bytes(byte for _, byte in self.taken)


@dataclass
class Snapshot:
    edge: int
    nt: int
    local: int


class Root:
    """Network time of a virtual root whose clock runs ROOT_PPM fast of the follower's."""

    def __init__(self, ppm, start_ticks):
        self.rate = 1 + Fraction(ppm, 1_000_000)
        self.start = start_ticks

    def time_at(self, stamp):
        """Root time (48.16) at an instant given as a follower stamp in 1/64 tick."""
        ticks = self.start + Fraction(stamp, 64) * self.rate
        return round(ticks * (1 << 16)) & AIR_MASK


class Bench:
    """Clock, reset, APB host and radio of one cty_tsu, cycle by cycle at its ports."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.rx = {}
        self.attempt = None
        self.frames = []
        self.check_from = None
        self.control_unknown = {}
        self.data_unknown = {}
        self.tx_errors = []
        self.apb = Lock()

    async def start(self):
        # Drive every input to a known value and hold reset
        dut = self.dut
        dut.rst_n.value = 0
        for name in INPUTS:
            getattr(dut, name).value = 0
        dut.radio_tsu_tx_ready.value = 1
        Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=True)
        cocotb.start_soon(self._cycles())

    async def reset(self, cycles=8):
        """Hold rst_n low and release it; returns the edge that ends the first cycle with rst_n high."""
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        return edge_now() + 1

    async def _cycles(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            edge = edge_now()
            self._drive(edge + 1)
            await FallingEdge(dut.clk)
            await ReadOnly()
            self._sample(edge + 1)

    def _drive(self, edge):
        """Inputs of the cycle that ends at edge."""
        dut = self.dut
        sfd, phase, byte = self.rx.pop(edge, (0, 0, None))
        dut.radio_tsu_sfd.value = sfd
        dut.radio_tsu_sfd_phase.value = phase
        dut.radio_tsu_rx_valid.value = int(byte is not None)
        dut.radio_tsu_rx_phr.value = int(byte is not None and byte[1])
        dut.radio_tsu_rx_data.value = byte[0] if byte is not None else 0

        # Start the transmission in the cycle after the first offered byte
        start = self.attempt is not None and self.attempt.start_edge is None
        if start:
            self.attempt.start_edge = edge
        dut.radio_tsu_tx_start.value = int(start)

    def _sample(self, edge):
        """Outputs of the cycle that ends at edge."""
        dut = self.dut
        values = {name: getattr(dut, name).value for name in CONTROL_OUTPUTS + DATA_OUTPUTS}
        if self.check_from is not None and edge >= self.check_from:
            for name in CONTROL_OUTPUTS:
                if not known(values[name]):
                    self.control_unknown.setdefault(name, []).append((edge, str(values[name])))
            for name in DATA_OUTPUTS:
                if not known(values[name]):
                    self.data_unknown.setdefault(name, []).append((edge, str(values[name])))

        # Take every offered byte, since ready is always high
        if str(values["tsu_radio_tx_valid"]) != "1":
            return
        data = values["tsu_radio_tx_data"]
        if not known(data):
            self.tx_errors.append(f"edge {edge}: tsu_radio_tx_data is {data} while valid")
            return
        if self.attempt is None:
            self.attempt = Attempt(edge)
            self.log.info("TX frame offered at edge %d", edge)
        self.attempt.taken.append((edge, int(data)))
        taken = self.attempt.taken
        if len(taken) == 1 + (taken[0][1] & 0x7F):
            self.frames.append(self.attempt)
            self.log.info("TX frame of %d bytes done at edge %d", len(taken), edge)
            self.attempt = None

    def send_frame(self, sfd_edge, data, phase):
        """SFD at sfd_edge and the bytes back to back after it; returns the edge of the last byte."""
        self.rx[sfd_edge] = (1, phase, None)
        edge = sfd_edge
        for index, byte in enumerate(data):
            edge += 1
            self.rx[edge] = (0, 0, (byte, index == 0))
        return edge

    async def wait_edge(self, edge, what):
        """Wait until rising edge `edge` has passed, printing progress."""
        while edge_now() < edge:
            count = min(PROGRESS_CYCLES, edge - edge_now())
            await ClockCycles(self.dut.clk, count)
            self.log.info("cycle %d, %s at %d", edge_now(), what, edge)

    # Host
    async def access(self, offset, write=False, data=0):
        """One APB transfer; returns (prdata, pslverr, pready, edge that ends the access phase)."""
        dut = self.dut
        async with self.apb:
            await RisingEdge(dut.clk)
            setup = edge_now()
            dut.psel.value = 1
            dut.penable.value = 0
            dut.pwrite.value = int(write)
            dut.paddr.value = offset
            dut.pwdata.value = data & 0xFFFF_FFFF
            await RisingEdge(dut.clk)
            dut.penable.value = 1
            await FallingEdge(dut.clk)
            await ReadOnly()
            result = (dut.prdata.value, str(dut.pslverr.value), str(dut.pready.value), setup + 2)
            await RisingEdge(dut.clk)
            dut.psel.value = 0
            dut.penable.value = 0
            dut.pwrite.value = 0
        return result

    async def read(self, name):
        prdata, error, ready, _ = await self.access(REGISTERS[name].offset)
        assert ready == "1" and error == "0", f"read of {name}: pready {ready}, pslverr {error}"
        assert known(prdata), f"read of {name} returned {prdata}"
        return int(prdata)

    async def write(self, name, value):
        _, error, ready, _ = await self.access(REGISTERS[name].offset, write=True, data=value)
        assert ready == "1" and error == "0", f"write of {name}: pready {ready}, pslverr {error}"

    async def snapshot(self):
        prdata, _, _, edge = await self.access(REGISTERS["NT_LO"].offset)
        assert known(prdata), f"NT_LO read {prdata}"
        nt_high = await self.read("NT_HI")
        local_low = await self.read("LOCAL_LO")
        local_high = await self.read("LOCAL_HI")
        return Snapshot(edge, (nt_high << 32) | int(prdata), ((local_high & 0xFFFF) << 32) | local_low)


@cocotb.test(**TIMEOUT)
async def test_reset_from_x(dut):
    """Every control output is known from the first cycle after reset, starting from X."""
    bench = Bench(dut)
    await bench.start()
    release = await bench.reset(cycles=8)
    bench.check_from = release
    dut._log.info("rst_n released before edge %d, checking the outputs of every cycle", release)

    # Run idle, then read every register
    await bench.wait_edge(release + 300, "idle run ends")
    unknown_reads = {}
    for name, register in REGISTERS.items():
        prdata, error, ready, _ = await bench.access(register.offset)
        if not known(prdata):
            unknown_reads[name] = unknown_bits(prdata)
        dut._log.info("read %-12s %s pslverr %s pready %s", name, prdata, error, ready)
    await bench.wait_edge(edge_now() + 20, "run ends")

    # Report what is still unknown
    for name in DATA_OUTPUTS:
        cycles = bench.data_unknown.get(name, [])
        if cycles:
            dut._log.warning("data output %s was X in %d cycles, first at edge %d (%s), last at edge %d",
                             name, len(cycles), cycles[0][0], cycles[0][1], cycles[-1][0])
        else:
            dut._log.info("data output %s known in every cycle", name)
    for name, bits in unknown_reads.items():
        dut._log.warning("register %s reads X in bits %s", name, bits)
    failures = []
    for name in CONTROL_OUTPUTS:
        cycles = bench.control_unknown.get(name, [])
        if cycles:
            failures.append(f"{name} is {cycles[0][1]} at edge {cycles[0][0]} ({len(cycles)} cycles)")
        else:
            dut._log.info("control output %s known in every cycle from edge %d", name, release)
    assert not failures, "control outputs not known after reset: " + "; ".join(failures)


@cocotb.test(**TIMEOUT)
async def test_follower_relay(dut):
    """A follower adopts a root, applies its fits and relays a sync with its own network time."""
    bench = Bench(dut)
    root = Root(ROOT_PPM, ROOT_START_TICKS)
    own_template = Template.default(src=NODE_ID)
    root_template = Template.default(src=ROOT_ID)
    root_corr = inserted_correction(0, ROOT_HOP_COMP)
    await bench.start()
    release = await bench.reset()
    bench.check_from = release

    # Configure the follower
    dut._log.info("configuring node %#x as a follower", NODE_ID)
    await bench.wait_edge(release + 2, "reset release")
    writes = {
        "TX_LATENCY": TX_LATENCY,
        "RX_LATENCY": RX_LATENCY,
        "HOP_COMP": HOP_COMP,
        "SYNC_PERIOD": SYNC_PERIOD_UNITS,
        "ROOT_TIMEOUT": ROOT_TIMEOUT_UNITS,
        "BACKOFF": place("BACKOFF_UNIT", BACKOFF_UNIT) | place("BACKOFF_EXP", BACKOFF_EXP)
        | place("MAX_RETRIES", 3) | place("HOP_LIMIT", 8),
        "IRQ_ENABLE": irq_mask("LOCK", "SYNC_ACCEPT", "TX_DONE"),
        **own_template.register_words(),
    }
    for name, value in writes.items():
        await bench.write(name, value)
    for name, value in writes.items():
        readback = await bench.read(name)
        assert readback == value, f"{name} reads {readback:#x}, written {value:#x}"
    await bench.write("CTRL", place("NODE_ID", NODE_ID) | place("ENABLE", 1))
    await bench.wait_edge(edge_now() + 40, "start-up ends")
    snap = await bench.snapshot()
    assert snap.nt == snap.local << 16, f"unlocked node: NT {snap.nt:#x}, local {snap.local:#x}"

    def local_at(edge):
        return snap.local + edge - snap.edge

    # Send two syncs one period apart
    points = []
    sfd_edge = edge_now() + 20
    for index, phase in enumerate(PHASES):
        seq = FIRST_SEQ + index
        stamp = rx_stamp(local_at(sfd_edge), phase, RX_LATENCY)
        fields = SyncFields(root=ROOT_ID, seq=seq, hop=0, time=root.time_at(stamp), corr=root_corr)
        last = bench.send_frame(sfd_edge, air_bytes(build_sync_psdu(root_template, fields)), phase)
        points.append((stamp, last))
        dut._log.info("sync seq %d: SFD at edge %d phase %d, stamp %#x, time %#x, last byte at edge %d",
                      seq, sfd_edge, phase, stamp, fields.time, last)
        await bench.wait_edge(last + FIT_DELAY + 8, "fit of seq %d applies" % seq)

        # Check the fit
        status = await bench.read("STATUS")
        irq_status = await bench.read("IRQ_STATUS")
        dut._log.info("after fit %d: STATUS %#010x IRQ_STATUS %#06x", index + 1, status, irq_status)
        assert register_field(status, "ROLE") == ROLE_FOLLOWER, f"role {register_field(status, 'ROLE')}"
        assert register_field(status, "ROOT_ID") == ROOT_ID, f"root {register_field(status, 'ROOT_ID'):#x}"
        assert register_field(status, "HOP") == 1, f"hop {register_field(status, 'HOP')}"
        assert register_field(status, "TABLE_POINTS") == index + 1, (
            f"{register_field(status, 'TABLE_POINTS')} points after {index + 1} syncs")
        assert register_field(status, "LOCKED") == index, "lock must follow the second point only"
        expected = irq_mask("SYNC_ACCEPT", "TIME_STEP", "STAMP_READY")
        expected |= irq_mask("LOCK") if index else irq_mask("ROOT_CHANGE")
        assert irq_status == expected, f"IRQ_STATUS {irq_status:#06x}, expected {expected:#06x}"
        await bench.write("IRQ_STATUS", irq_status)
        snap_fit = await bench.snapshot()
        error = signed(snap_fit.nt - root.time_at(snap_fit.local * 64), 64)
        dut._log.info("network time after fit %d is %.4f ticks from the root", index + 1, error / (1 << 16))
        assert abs(error) <= HOP_TOLERANCE, f"network time {error / (1 << 16):.3f} ticks off the root"
        sfd_edge += SYNC_PERIOD_UNITS * TIMER_UNIT

    # Wait for the relay of the second sync
    deadline = edge_now() + RELAY_WAIT
    if not bench.frames:
        dut._log.info("waiting for the relay until edge %d", deadline)
    while not bench.frames and edge_now() < deadline:
        await ClockCycles(dut.clk, 10)
    assert not bench.tx_errors, "; ".join(bench.tx_errors)
    assert len(bench.frames) == 1, f"{len(bench.frames)} frames sent, expected the relay of seq {FIRST_SEQ + 1}"
    frame = bench.frames[0]
    data = frame.data()
    psdu = data[1:]
    dut._log.info("relay: tx_start at edge %d, bytes %s", frame.start_edge, data.hex())

    # Check the relayed frame
    assert data[0] == own_template.sync_length(), f"PHR {data[0]}"
    assert fcs_ok(psdu), "bad FCS on the relayed frame"
    sent = SyncFields.from_payload(psdu[own_template.length:own_template.length + PAYLOAD_BYTES])
    sent_stamp = tx_stamp(local_at(frame.start_edge), TX_LATENCY)
    expected_time = inserted_time(root.time_at(sent_stamp), HOP_COMP)
    time_error = signed(sent.time - expected_time, 64)
    dut._log.info("relayed time %#x, expected %#x, error %.4f ticks (%.3f ns)", sent.time, expected_time,
                  time_error / (1 << 16), time_error / (1 << 16) * CLOCK_PS / 1000)
    assert abs(time_error) <= HOP_TOLERANCE, f"relayed time {time_error / (1 << 16):.3f} ticks off"
    expected_fields = SyncFields(root=ROOT_ID, seq=FIRST_SEQ + 1, hop=1, time=sent.time,
                                 corr=inserted_correction(root_corr, HOP_COMP))
    expected_psdu = build_sync_psdu(own_template, expected_fields)
    assert psdu == expected_psdu, f"relayed {psdu.hex()}\nexpected {expected_psdu.hex()}"

    # Check the registers after the relay
    await bench.wait_edge(edge_now() + 10, "frame end")
    status = await bench.read("STATUS")
    irq_status = await bench.read("IRQ_STATUS")
    dut._log.info("after the relay: STATUS %#010x IRQ_STATUS %#06x", status, irq_status)
    assert register_field(status, "LOCKED") and register_field(status, "IN_SYNC"), "not locked and in sync"
    assert irq_status == irq_mask("TX_DONE", "STAMP_READY"), f"IRQ_STATUS {irq_status:#06x}"
    assert str(dut.tsu_host_irq.value) == "1", "tsu_host_irq low with TX_DONE enabled"
    assert await bench.read("LAST_HOP") == 0
    assert await bench.read("LAST_CORR") == root_corr
    rate = signed(await bench.read("RATE"), 32) / (1 << 40) * 1e6
    spread = points[1][0] - points[0][0]
    rate_limit = ROOT_PPM * 2 * 128 * 64 / spread
    dut._log.info("rate %.3f ppm, root %+d ppm, limit %.3f ppm", rate, ROOT_PPM, rate_limit)
    assert abs(rate - ROOT_PPM) <= rate_limit, f"rate {rate:.3f} ppm against {ROOT_PPM} ppm"

    # Check the stamp queue: two RX stamps and the TX stamp
    entries = []
    while True:
        high = await bench.read("STAMP_HI")
        if not register_field(high, "STAMP_VALID"):
            break
        low = await bench.read("STAMP_LO")
        entries.append((register_field(high, "STAMP_TX"), (register_field(high, "STAMP_HI_BITS") << 32) | low))
        await bench.write("STAMP_POP", 0)
    expected_entries = [(0, points[0][0]), (0, points[1][0]), (1, sent_stamp)]
    assert entries == expected_entries, f"stamps {entries}, expected {expected_entries}"

    failures = [f"{name} is {cycles[0][1]} at edge {cycles[0][0]}" for name, cycles in bench.control_unknown.items()]
    assert not failures, "; ".join(failures)
    dut._log.info("relay of seq %d checked", FIRST_SEQ + 1)
