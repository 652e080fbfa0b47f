"""Network environment for cty_net_tb_top: one cty_tsu and one cty_tsch per node.

Each node is a TSU Node of dv/tb/env.py (its APB master, register model,
snapshots and configure) with the TSCH radio of dv/tb/tsch_radio.py on the
radio TX port, a TschHost facet for the TSCH registers and packet RAM, and
an RX driver that adds the TSU's SFD phase word. The air is the
channel-aware Air of tsch_radio with links, random loss, corruption and CCA
busy. Edges are numbered as in both environments: values sampled at edge k
are the ones of the cycle that ends at edge k.

NetEnv(dut, ppm, seed)
    nodes: NetNode list. air: NetAir. start() starts the clocks at random
    phases and resets every node. rng: the test's random.Random.
NetNode
    The TSU Node API (read, write, configure, snapshot, enable, relock).
    tsch: TschHost with the TSCH register and RAM API of TschNode. radio,
    rx: the TSCH radio and the RX driver. rx_latency_64: true RX latency in
    1/64 tick. tx_latency_64(): the TSU TX_LATENCY that matches the radio.
    Each radio attempt carries network_time, the TSU's network time in
    the cycle in which valid rose.
    sleep(cycles) waits cheaply. reset(cycles) resets the node's TSU, TSCH
    and radio together. tsu_offers: edges at which the TSU offered a frame.
NetAir
    connect(a, b), link(a, b), loss[(a, b)], corrupt_rate[(a, b)],
    cca_busy_rate[node], and the Air API of tsch_radio.
"""

import random
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Lock, ReadOnly, RisingEdge, Timer

from dv.model.timing import first_edge_at_or_after, phase_word
from dv.model.tsch.regs import REGISTERS as TSCH_REGISTERS
from dv.tb.env import Node, now_fs
from dv.tb.tsch_env import TschNode
from dv.tb.tsch_radio import Air, Radio, Reception, RxDriver

TSCH_BUS = ("psel", "penable", "pwrite", "paddr", "pwdata", "pready", "prdata", "pslverr")
QUIET_INPUTS = ("psel", "penable", "pwrite", "paddr", "pwdata", "tsch_psel", "tsch_penable", "tsch_pwrite",
                "tsch_paddr", "tsch_pwdata", "radio_tsch_sfd", "radio_tsu_sfd_phase", "radio_tsch_rx_valid",
                "radio_tsch_rx_phr", "radio_tsch_rx_data", "radio_tsch_tx_ready", "radio_tsch_tx_start",
                "radio_tsch_cca_abort")


class NetRxDriver(RxDriver):
    """RX driver of tsch_radio with a fractional RX latency and the TSU's phase word."""

    def __init__(self, node):
        super().__init__(node)
        self.phase_driven = 0

    def arrival(self, frame, corrupt):
        node = self.node
        detect = frame.sfd_fs + round(Fraction(node.rx_latency_64 * node.tick_fs, 64))
        edge, edge_fs = first_edge_at_or_after(detect, node.first_edge_fs, node.tick_fs)
        reception = Reception(frame, corrupt, edge)
        reception.phase = phase_word(edge_fs, detect, node.tick_fs)
        self.pending.append(reception)

    def drive(self, edge):
        super().drive(edge)
        current = self.current
        if self.driven[0] and current is not None and current.sfd_edge == edge \
                and current.phase != self.phase_driven:
            self.node.dut.radio_tsu_sfd_phase[self.node.index].value = current.phase
            self.phase_driven = current.phase


class NetAir(Air):
    """Air of tsch_radio with links between nodes, random corruption and random CCA busy."""

    def __init__(self, env):
        super().__init__(env)
        self.links = set()
        self.corrupt_rate = {}
        self.cca_busy_rate = {}
        self.cca_rng = random.Random(env.seed + 13)

    def connect(self, a, b):
        self.links.update({(a, b), (b, a)})

    def disconnect(self, a, b):
        self.links.difference_update({(a, b), (b, a)})

    def link(self, a, b):
        return (a, b) in self.links

    def channel_busy(self, channel, t_fs, own):
        for frame in self.frames[-32:]:
            if frame.tx is not None and frame.tx != own and (frame.tx, own) in self.links \
                    and frame.channel == channel and frame.sfd_fs <= t_fs \
                    and (frame.end_fs is None or frame.end_fs > t_fs):
                return True
        return self.cca_rng.random() < self.cca_busy_rate.get(own, 0.0)

    def launch(self, frame):
        self.frames.append(frame)
        frame.lost = []
        for node in self.env.nodes:
            key = (frame.tx, node.index)
            if node.index == frame.tx or key not in self.links:
                continue
            if key in self.one_shot_drop or self.rng.random() < self.loss.get(key, 0.0):
                self.one_shot_drop.discard(key)
                frame.lost.append(node.index)
                continue
            corrupt = self.one_shot_corrupt.pop(key, None)
            if corrupt is None and self.rng.random() < self.corrupt_rate.get(key, 0.0):
                corrupt = (self.rng.randrange(3, 12), self.rng.randrange(8))
            node.rx.arrival(frame, corrupt)
        for waiter in list(self.waiters):
            tx, event, found = waiter
            if tx is None or tx == frame.tx:
                self.waiters.remove(waiter)
                found.append(frame)
                event.set()


class TschHost(TschNode):
    """TSCH register and packet RAM access of a node, on the harness's tsch_ APB bus."""

    def __init__(self, node):
        self.node = node
        self.env = node.env
        self.dut = node.dut
        self.index = node.index
        self.ppm = node.ppm
        self.tick_fs = node.tick_fs
        self.first_edge_fs = node.first_edge_fs
        self.clk = node.clk
        self.log = node.log
        self.lock = Lock()
        self.current_edge = -1
        self.values = {name: reg.reset for name, reg in TSCH_REGISTERS.items()}
        self.apb_waits = []
        self.apb_log = []
        self.on_edge = []
        self.h = {name: getattr(node.dut, f"tsch_{name}")[node.index] for name in TSCH_BUS}

    @property
    def in_reset(self):
        return self.node.in_reset

    def reset_values(self):
        self.values = {name: reg.reset for name, reg in TSCH_REGISTERS.items()}


class NetNode(Node):
    def __init__(self, env, index, ppm, phase_fs):
        super().__init__(env, index, ppm, phase_fs)
        self.radio = Radio(self)
        self.rx = NetRxDriver(self)
        self.tsch = TschHost(self)
        self.rx_latency_64 = 40 * 64
        self.rx_latency_true = 41
        self.completed_rx = []
        self.tsu_offers = []
        self.tsu_valid = 0
        self.cycles_run = 0
        self.clock_task = None

    def set_rx_latency(self, latency_64):
        """True RX latency in 1/64 tick; bytes follow the SFD report by at least one cycle."""
        self.rx_latency_64 = latency_64
        self.rx_latency_true = -(-latency_64 // 64) + 1

    def tx_latency_64(self):
        """TSU TX_LATENCY that puts its TX time at the SFD that this radio sends without CCA."""
        return 64 * (self.radio.lead - self.radio.start_delay - 1)

    def first_edge_at_or_after(self, t_fs):
        return first_edge_at_or_after(t_fs, self.first_edge_fs, self.tick_fs)[0]

    def tsu_owns(self):
        return False

    def rx_done(self, reception, edge):
        self.completed_rx.append((edge, reception))

    async def sleep(self, cycles):
        """Wait about `cycles` cycles without a trigger per cycle, then align to a rising edge."""
        if cycles > 2:
            await Timer((cycles - 1) * self.tick_fs, unit="fs")
        await RisingEdge(self.clk)

    async def _clock(self):
        self.clk.value = 0
        await Timer(self.first_edge_fs - now_fs(), unit="fs")
        Clock(self.clk, self.tick_fs, unit="fs", period_high=self.tick_fs // 2).start(start_high=True)

    async def _cycle_loop(self):
        dut, i = self.dut, self.index
        valid_h, rx_on_h = dut.tsch_radio_tx_valid[i], dut.tsch_radio_rx_on[i]
        data_h, cca_h, channel_h = dut.tsch_radio_tx_data[i], dut.tsch_radio_tx_cca[i], dut.tsch_radio_channel[i]
        ready_h, start_h, abort_h = dut.tsch_tsu_tx_ready[i], dut.tsch_tsu_tx_start[i], dut.tsch_tsu_cca_abort[i]
        tsu_valid_h = dut.tsu_tsch_tx_valid[i]
        nt_h = dut.tsu_tsch_network_time[i]
        radio = self.radio
        while True:
            await RisingEdge(self.clk)
            edge = self.edge_at(now_fs())
            self.current_edge = edge
            self.rx.drive(edge + 1)
            radio.drive(edge + 1)
            await ReadOnly()
            self.cycles_run += 1
            valid = int(valid_h.value)
            rx_on = int(rx_on_h.value)
            data = cca = 0
            channel = radio.channel
            if valid or rx_on:
                channel = int(channel_h.value)
            if valid:
                data, cca = int(data_h.value), int(cca_h.value)
            tsu_valid = int(tsu_valid_h.value)
            if tsu_valid and not self.tsu_valid and not self.in_reset:
                self.tsu_offers.append(edge + 1)
            self.tsu_valid = tsu_valid
            radio.sample(edge + 1, valid, data, cca, channel, rx_on)
            attempt = radio.attempt

            # note the network time at the rise of valid, so that tests can place the attempt in its slot
            if attempt is not None and attempt.rise_edge == edge + 1:
                attempt.network_time = int(nt_h.value)
            if valid and attempt is not None and attempt.frame is not None \
                    and (int(ready_h.value) or int(start_h.value) or int(abort_h.value)):
                attempt.frame.owner = "tsu"
            for hook in self.on_edge:
                hook(self, edge + 1)

    async def reset(self, cycles=4, on_release=None):
        """Reset the node's TSU, TSCH and radio together; returns the release edge e.

        The first cycle out of reset ends at e + 1.
        """
        if self.events is not None:
            await self.events.pause()
        await RisingEdge(self.clk)
        await Timer(self.env.rng.randrange(1, self.tick_fs // 2), unit="fs")
        self.dut.rst_n[self.index].value = 0
        self.in_reset = True
        self.apb.clear()

        # drop a host access that a cancelled task left behind on either bus
        for name in ("psel", "penable", "tsch_psel", "tsch_penable"):
            getattr(self.dut, name)[self.index].value = 0
        self.model.reset()
        self.tsch.reset_values()
        if self.events is not None:
            self.events.reset()
        self.radio.reset()
        self.rx.reset()
        self.tsu_valid = 0
        await self.cycles(cycles)
        await Timer(self.tick_fs // 4, unit="fs")
        self.dut.rst_n[self.index].value = 1
        release_edge = self.edge_at(now_fs()) + 2
        if on_release is not None:
            on_release(release_edge)
        await self.wait_edge(release_edge)
        self.in_reset = False
        if self.events is not None:
            self.events.resume()
        return release_edge


class NetEnv:
    def __init__(self, dut, ppm, seed=0):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = dut._log
        self.nodes = [NetNode(self, i, value, self.rng.randrange(1_000_000, 12_000_000))
                      for i, value in enumerate(ppm)]
        self.air = NetAir(self)
        self._tasks = []

    async def start(self):
        dut = self.dut

        # hold instances without a node in reset with a stopped clock
        for i in range(len(dut.clk)):
            dut.clk[i].value = 0
            for name in QUIET_INPUTS + ("radio_tsch_tx_ready",):
                getattr(dut, name)[i].value = 0
            dut.rst_n[i].value = 1
        await Timer(1, unit="ps")
        for i in range(len(dut.clk)):
            dut.rst_n[i].value = 0
        for node in self.nodes:
            self._tasks.append(cocotb.start_soon(node._clock()))
            self._tasks.append(cocotb.start_soon(node._cycle_loop()))
        await self.reset_all()
        self.log.info("clocks at %s ppm", ", ".join(f"{node.ppm:+.1f}" for node in self.nodes))

    async def reset_all(self, cycles=4):
        tasks = [cocotb.start_soon(node.reset(cycles)) for node in self.nodes]
        return [await task for task in tasks]

    def radio_errors(self):
        return [error for node in self.nodes for error in node.radio.errors]


__all__ = ["NetEnv", "NetNode", "NetAir", "TschHost"]
