"""Multi-node cocotb environment for cty_tsch_tb_top.

Typical use in a cocotb test::

    env = TschEnv(dut, ppm=[0, 150], seed=5)
    await env.start()                        # clocks, reset, cycle loops
    node = env.nodes[0]
    await node.setup(template)               # time units, template, leads
    await node.write("PAN_ID", 0xABCD)
    await node.write_frame(0, body)          # TX buffer 0
    meta, data = await node.read_rx(0)       # RX buffer 0 and its metadata

Clock edges of a node are numbered from 0 at first_edge_fs. Values sampled
at edge k are the ones present in the cycle that ends at edge k, and inputs
for that cycle are driven right after edge k - 1. Network time comes from
the harness: ideal ticks of 12.5 ns plus the node's offset, sampled at each
of the node's edges, so the value present in the cycle that ends at edge k
is the ideal time at edge k - 1 plus the offset.
"""

import random
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, Lock, ReadOnly, RisingEdge, Timer

from dv.model.timing import first_edge_at_or_after, period_fs
from dv.model.tsch.regs import (
    FIELDS,
    IRQ,
    RAM_BASE,
    REGISTERS,
    hop_words,
    links_word,
)
from dv.model.tsch.schedule import NT_MASK, Link, Template
from dv.tb.tsch_radio import TICK_FS, Air, Radio, RxDriver, TsuSource

RESET_LOW_OUTPUTS = ("pready", "tsch_radio_tx_valid", "tsch_radio_rx_on", "tsch_radio_tx_cca",
                     "tsch_host_irq", "tsch_tsu_tx_ready", "tsch_tsu_tx_start", "tsch_tsu_cca_abort")


def now_fs():
    return int(get_sim_time("step"))


class TschNode:
    def __init__(self, env, index, ppm, phase_fs, offset):
        self.env = env
        self.dut = env.dut
        self.index = index
        self.ppm = ppm
        self.tick_fs = period_fs(ppm)
        self.first_edge_fs = phase_fs
        self.clk = env.dut.clk[index]
        self.log = env.log
        self.lock = Lock()
        self.in_reset = True
        self.current_edge = -1
        self.offset = offset
        self.values = {name: reg.reset for name, reg in REGISTERS.items()}
        self.radio = Radio(self)
        self.rx = RxDriver(self)
        self.tsu = TsuSource(self)
        self.rx_latency_true = 40
        self.report_tsu_sync_frames = True
        self.irq_value = 0
        self.apb_waits = []
        self.apb_log = []
        self.on_edge = []
        self.completed_rx = []
        self.reset_errors = []
        dut, i = self.dut, index
        self.h = {name: getattr(dut, name)[i] for name in (
            "tsch_radio_tx_valid", "tsch_radio_tx_data", "tsch_radio_tx_cca", "tsch_radio_channel",
            "tsch_radio_rx_on", "tsch_tsu_tx_ready", "tsch_tsu_tx_start", "tsch_tsu_cca_abort",
            "tsch_host_irq", "pready", "prdata", "pslverr", "psel", "penable", "pwrite", "paddr",
            "pwdata", "tsu_tsch_network_time", "tsu_tsch_step", "tb_nt_offset", "tb_sync", "rst_n")}

    # Edges
    def edge_time(self, edge):
        return self.first_edge_fs + edge * self.tick_fs

    def edge_at(self, t_fs):
        return (t_fs - self.first_edge_fs) // self.tick_fs

    def first_edge_at_or_after(self, t_fs):
        return first_edge_at_or_after(t_fs, self.first_edge_fs, self.tick_fs)[0]

    def last_edge(self):
        return self.edge_at(now_fs())

    def nt_of_fs(self, t_fs):
        """Network time (whole ticks) that this node's model gives at t_fs."""
        return (t_fs // TICK_FS + self.offset) & NT_MASK

    def nt_in_cycle(self, edge):
        """Network time present in the cycle that ends at edge."""
        return self.nt_of_fs(self.edge_time(edge - 1))

    def ticks_of_fs(self, t_fs):
        """Network time at t_fs as an exact fraction of ticks (not wrapped)."""
        return Fraction(t_fs, TICK_FS) + self.offset

    async def wait_edge(self, edge):
        while self.last_edge() < edge:
            await RisingEdge(self.clk)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.clk)

    async def wait_nt(self, instant, margin=0):
        """Wait until this node's network time has reached instant + margin."""
        target = (instant + margin) & NT_MASK
        now = self.nt_of_fs(now_fs())
        ahead = (target - now) & NT_MASK
        if ahead < 1 << 47:
            await Timer(ahead * TICK_FS + TICK_FS, unit="fs")
        await RisingEdge(self.clk)

    # Time port
    def set_sync(self, value):
        self.h["tb_sync"].value = int(value)

    def step(self, delta):
        """Step this node's network time by delta ticks at its next edge, with the step strobe."""
        self.offset = (self.offset + delta) & NT_MASK
        self.h["tb_nt_offset"].value = self.offset

    async def step_in_cycle(self, cycle, delta):
        """Step by delta so that tsu_tsch_step is high in the cycle that ends at edge cycle."""
        if self.last_edge() > cycle - 2:
            raise AssertionError(f"node {self.index}: cycle {cycle} too close for a step")
        await self.wait_edge(cycle - 2)
        self.step(delta)

    def tsu_owns(self):
        return False

    # Clock and the cycle loop
    async def _clock(self):
        self.clk.value = 0
        await Timer(self.first_edge_fs - now_fs(), unit="fs")
        Clock(self.clk, self.tick_fs, unit="fs", period_high=self.tick_fs // 2).start(start_high=True)

    async def _cycle_loop(self):
        h = self.h
        while True:
            await RisingEdge(self.clk)
            edge = self.edge_at(now_fs())
            self.current_edge = edge
            self.rx.drive(edge + 1)
            self.radio.drive(edge + 1)
            self.tsu.drive(edge + 1)
            await FallingEdge(self.clk)
            await ReadOnly()
            valid = int(h["tsch_radio_tx_valid"].value)
            rx_on = int(h["tsch_radio_rx_on"].value)
            data = int(h["tsch_radio_tx_data"].value) if valid else 0
            cca = int(h["tsch_radio_tx_cca"].value) if valid else 0
            channel = int(h["tsch_radio_channel"].value) if valid or rx_on else self.radio.channel
            ready = int(h["tsch_tsu_tx_ready"].value)
            start = int(h["tsch_tsu_tx_start"].value)
            abort = int(h["tsch_tsu_cca_abort"].value)
            self.irq_value = int(h["tsch_host_irq"].value)
            if self.in_reset and edge + 1 > self.reset_check_from:
                high = [name for name in RESET_LOW_OUTPUTS if int(h[name].value)]
                if high:
                    self.reset_errors.append((edge + 1, high))
            self.radio.sample(edge + 1, valid, data, cca, channel, rx_on)
            self.tsu.sample(edge + 1, ready, start, abort)
            attempt = self.radio.attempt
            if attempt is not None and attempt.frame is not None and (ready or start or abort):
                attempt.frame.owner = "tsu"
            for hook in list(self.on_edge):
                hook(self, edge + 1)

    reset_check_from = 1 << 62

    def rx_done(self, reception, edge):
        """Last byte of a frame driven into this node in the cycle that ends at edge."""
        frame = reception.frame
        self.completed_rx.append((edge, reception))
        if frame.owner == "tsu" and self.report_tsu_sync_frames and frame.fcs_good() \
                and reception.corrupt is None:
            self.rx.sync_frame_edges.add(edge + 2)

    # Reset
    async def reset(self, cycles=4, on_release=None):
        """Pulse rst_n; returns the edge e at which the synchronized reset is released.

        The first cycle out of reset ends at e + 1. on_release(e) is called as
        rst_n rises, so an access can be set up for that cycle.
        """
        await RisingEdge(self.clk)
        await Timer(self.env.rng.randrange(1, self.tick_fs // 2), unit="fs")
        self.h["rst_n"].value = 0
        self.in_reset = True
        self.reset_check_from = self.edge_at(now_fs()) + 1
        self.values = {name: reg.reset for name, reg in REGISTERS.items()}
        self.radio.reset()
        self.rx.reset()
        self.tsu.reset()
        await self.cycles(cycles)
        await Timer(self.tick_fs // 4, unit="fs")
        self.h["rst_n"].value = 1
        release_edge = self.edge_at(now_fs()) + 2
        if on_release is not None:
            on_release(release_edge)
        await self.wait_edge(release_edge)
        self.in_reset = False
        self.reset_check_from = 1 << 62
        return release_edge

    # APB
    async def access(self, offset, write=False, data=0, now=False):
        """One APB3 transfer; returns (prdata, pslverr, wait cycles).

        The setup phase is the cycle after the next edge, or with now=True
        the current cycle (call right after an edge). access_edge is then
        the edge that ends the access phase.
        """
        h = self.h
        async with self.lock:
            if not now:
                await RisingEdge(self.clk)
            h["psel"].value = 1
            h["penable"].value = 0
            h["pwrite"].value = int(write)
            h["paddr"].value = offset & 0xFFF
            h["pwdata"].value = data & 0xFFFFFFFF
            await RisingEdge(self.clk)
            h["penable"].value = 1
            waits = 0
            while True:
                await FallingEdge(self.clk)
                await ReadOnly()
                if int(h["pready"].value):
                    result = (int(h["prdata"].value), int(h["pslverr"].value))
                    break
                waits += 1
                if waits > 64:
                    raise AssertionError(f"node {self.index}: pready low for 64 cycles at {offset:#x}")
                await RisingEdge(self.clk)
            await RisingEdge(self.clk)
            self.access_edge = self.last_edge()
            h["psel"].value = 0
            h["penable"].value = 0
            h["pwrite"].value = 0
        self.apb_waits.append((offset, waits))
        self.apb_log.append((offset, waits, write))
        return result[0], result[1], waits

    async def write_in_cycle(self, cycle, offset, value):
        """Write with its access phase in the cycle that ends at edge cycle, so its command lands in cycle + 1."""
        if self.last_edge() > cycle - 2:
            raise AssertionError(f"node {self.index}: cycle {cycle} too close for an access")
        await self.wait_edge(cycle - 2)
        _, error, waits = await self.access(offset, True, value, now=True)
        if error or waits or self.access_edge != cycle:
            raise AssertionError(f"node {self.index}: write of {offset:#x} ended at edge {self.access_edge} "
                                 f"with {waits} waits, PSLVERR {error}, not in cycle {cycle}")

    async def read_raw(self, offset):
        value, error, _ = await self.access(offset)
        if error:
            raise AssertionError(f"node {self.index}: PSLVERR reading {offset:#x}")
        return value

    async def write_raw(self, offset, value):
        _, error, _ = await self.access(offset, True, value)
        if error:
            raise AssertionError(f"node {self.index}: PSLVERR writing {offset:#x}")

    async def read(self, name):
        if name in FIELDS:
            register, low, width = FIELDS[name]
            return (await self.read_raw(REGISTERS[register].offset) >> low) & ((1 << width) - 1)
        return await self.read_raw(REGISTERS[name].offset)

    async def write(self, name, value):
        if name in FIELDS:
            register, low, width = FIELDS[name]
            mask = ((1 << width) - 1) << low
            value = (self.values[register] & ~mask) | (value << low & mask)
            name = register
        self.values[name] = value
        await self.write_raw(REGISTERS[name].offset, value)

    async def irq_status(self):
        return await self.read("IRQ_STATUS")

    async def clear_irq(self, mask=0xFFF):
        await self.write_raw(REGISTERS["IRQ_STATUS"].offset, mask)

    # Packet RAM
    async def ram_write(self, word, value):
        _, error, waits = await self.access(RAM_BASE + 4 * word, True, value)
        assert not error, f"node {self.index}: PSLVERR on RAM word {word}"
        return waits

    async def ram_read(self, word):
        value, error, _ = await self.access(RAM_BASE + 4 * word)
        assert not error, f"node {self.index}: PSLVERR on RAM word {word}"
        return value

    async def write_bytes(self, word, data):
        padded = bytes(data) + bytes(-len(data) % 4)
        for index in range(0, len(padded), 4):
            await self.ram_write(word + index // 4, int.from_bytes(padded[index:index + 4], "little"))

    async def read_bytes(self, word, length):
        out = bytearray()
        for index in range((length + 3) // 4):
            out += (await self.ram_read(word + index)).to_bytes(4, "little")
        return bytes(out[:length])

    async def write_frame(self, descriptor, body):
        await self.write_bytes(32 * descriptor, body)

    async def write_links(self, handle, bank, links):
        for index, link in enumerate(links):
            word = link.word() if isinstance(link, Link) else link
            await self.ram_write(128 + 64 * handle + 32 * bank + index, word)

    async def read_meta(self, buffer):
        words = [await self.ram_read(480 + 4 * buffer + k) for k in range(4)]
        return {
            "length": words[0] & 0x7F,
            "ack": words[0] >> 7 & 1,
            "nack": words[0] >> 8 & 1,
            "slotframe": words[0] >> 9 & 1,
            "channel": words[0] >> 10 & 0xF,
            "scan": words[0] >> 14 & 1,
            "asn": words[1] | (words[2] & 0xFF) << 32,
            "sfd_time": (words[2] >> 16) << 32 | words[3],
            "words": words,
        }

    async def read_rx(self, buffer):
        meta = await self.read_meta(buffer)
        return meta, await self.read_bytes(256 + 32 * buffer, meta["length"])

    # Configuration
    async def setup(self, template, csma=None, pan_id=None, short_addr=None, ext_addr=None):
        """Write the time units, template, leads and latencies, and the addresses given."""
        for name, value in template.registers().items():
            if value != self.values[name]:
                await self.write(name, value)
        if csma is not None:
            await self.write("CSMA", csma)
        if pan_id is not None:
            await self.write("PAN_ID", pan_id)
        if short_addr is not None:
            await self.write("SHORT_ADDR", short_addr)
        if ext_addr is not None:
            await self.write("EXT_ADDR_LO", ext_addr & 0xFFFFFFFF)
            await self.write("EXT_ADDR_HI", ext_addr >> 32)

    async def set_hopping(self, channels):
        low, high = hop_words(channels)
        await self.write("HOP_LIST_LO", low)
        await self.write("HOP_LIST_HI", high)
        await self.write("HOP_LEN", len(channels))

    async def set_slotframe(self, handle, size, links, start_index=0, bank=0, enable=True):
        await self.write_links(handle, bank, links)
        counts = {0: 0, 1: 0}
        counts[bank] = len(links)
        await self.write(f"SF{handle}_SIZE", size)
        await self.write(f"SF{handle}_LINKS", links_word(counts[0], counts[1], start_index))
        await self.write(f"SF{handle}_CTRL", int(enable))

    async def start_schedule(self, start_asn, start_time):
        await self.write("START_ASN_LO", start_asn & 0xFFFFFFFF)
        await self.write("START_ASN_HI", start_asn >> 32 & 0xFF)
        await self.write("START_TIME_LO", start_time & 0xFFFFFFFF)
        await self.write("START_TIME_HI", start_time >> 32 & 0xFFFF)
        await self.write("RUN", 1)


class TschEnv:
    def __init__(self, dut, nodes=None, ppm=None, seed=0):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = dut._log
        count = nodes or (len(ppm) if ppm else 1)
        ppm = ppm if ppm is not None else [self.rng.uniform(-200, 200) for _ in range(count)]
        base = self.rng.randrange(1 << 40, 1 << 46)
        self.nodes = [TschNode(self, i, ppm[i], self.rng.randrange(1, period_fs(ppm[i])), base)
                      for i in range(count)]
        self.air = Air(self)
        self._tasks = []

    async def start(self, sync=True):
        dut = self.dut

        # hold instances without a node in reset with a stopped clock
        for i in range(len(dut.clk)):
            if i >= len(self.nodes):
                dut.clk[i].value = 0
                dut.rst_n[i].value = 0
        for node in self.nodes:
            i = node.index
            for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "tb_sync", "tb_sync_frame",
                         "tsu_tsch_tx_valid", "tsu_tsch_tx_data", "radio_tsch_sfd", "radio_tsch_rx_valid",
                         "radio_tsch_rx_phr", "radio_tsch_rx_data", "radio_tsch_tx_ready",
                         "radio_tsch_tx_start", "radio_tsch_cca_abort"):
                getattr(dut, name)[i].value = 0
            dut.tb_nt_offset[i].value = node.offset
            dut.rst_n[i].value = 1
        await Timer(1, unit="ps")
        for node in self.nodes:
            dut.rst_n[node.index].value = 0
        for node in self.nodes:
            self._tasks.append(cocotb.start_soon(node._clock()))
            self._tasks.append(cocotb.start_soon(node._cycle_loop()))
        releases = await self.reset_all()
        for node in self.nodes:
            node.set_sync(sync)
        self.log.info("clocks at %s ppm, network time %#x", ", ".join(f"{n.ppm:+.1f}" for n in self.nodes),
                      self.nodes[0].nt_of_fs(now_fs()))
        return releases

    async def reset_all(self, cycles=4):
        tasks = [cocotb.start_soon(node.reset(cycles)) for node in self.nodes]
        return [await task for task in tasks]

    def check_clean(self):
        """Raise on radio protocol errors and outputs high in reset."""
        problems = []
        for node in self.nodes:
            problems += node.radio.errors
            problems += [f"node {node.index}: {names} high in reset at edge {edge}"
                         for edge, names in node.reset_errors]
        if problems:
            raise AssertionError("; ".join(problems[:8]))


def short_template(**changes):
    """The default template at US_TICKS = 1 and BYTE_TICKS = 8, as the integration guide suggests."""
    template = Template(us_ticks=1, byte_ticks=8)
    for name, value in changes.items():
        setattr(template, name, value)
    return template


__all__ = ["TschEnv", "TschNode", "short_template", "IRQ"]
