"""cocotb tests of cty_tsch_sched, with cty_tsch_slot giving slot time and moduli.

The schedule model below follows the walker, start index, change and cell
choice rules of the specification; it never looks at the design's state.
"""

import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]


def pkg_param(name):
    text = (ROOT / "rtl" / "cty_tsch_pkg.sv").read_text()
    return int(re.search(rf"localparam int unsigned {name} = (\d+);", text).group(1))


CAND_MAX = pkg_param("CAND_MAX")
START_LEAD = 1024
WALK_DELAY = 192
SETUP_LIMIT = 512
LINK_BASE = 128
NT_MOD = 1 << 48
NBR_ANY = 15
TICK_NS = 12.5


def signed48(value):
    value %= NT_MOD
    return value - NT_MOD if value >> 47 else value


def reached(nt, instant):
    return signed48(nt - instant) >= 0


class Link:
    """One link word of a slotframe bank."""

    def __init__(self, ts, choff=0, tx=False, rx=False, shared=False, sync=False, nbr=0):
        self.ts = ts
        self.choff = choff
        self.tx = tx
        self.rx = rx
        self.shared = shared
        self.sync = sync
        self.nbr = nbr

    def word(self):
        return (self.ts | self.choff << 16 | int(self.tx) << 20 | int(self.rx) << 21
                | int(self.shared) << 22 | int(self.sync) << 23 | self.nbr << 24)

    def __repr__(self):
        opts = "".join(c for c, f in (("T", self.tx), ("R", self.rx), ("S", self.shared),
                                       ("Y", self.sync)) if f)
        return f"L({self.ts},ch{self.choff},{opts},n{self.nbr})"


class Frame:
    """Host configuration of one slotframe."""

    def __init__(self, size, bank0=(), bank1=(), enable=True, start_index=0):
        self.size = size
        self.banks = [list(bank0), list(bank1)]
        self.counts = [len(bank0), len(bank1)]
        self.enable = enable
        self.start_index = start_index


class Walker:
    def __init__(self):
        self.active = False
        self.restart = False
        self.count = 0
        self.ptr = 0
        self.size = 1
        self.bank = 0
        self.swap_from = None


class ScheduleModel:
    """Walkers, changes and cell choice of the specification."""

    def __init__(self, frames, hop):
        self.frames = frames
        self.hop_cfg = hop
        self.walkers = [Walker() for _ in frames]
        self.hop = 0
        self.hop_len = 1
        self.changes = {}
        self.walks = {}
        self.errors = set()
        self.next_walk = None

    def start(self, asn):
        self.next_walk = asn
        for sf, frame in enumerate(self.frames):
            self.change(asn, ("sf", sf, frame.enable))
        self.change(asn, ("hop",))

    def change(self, target, what):
        changes = self.changes.setdefault(target, [])
        changes[:] = [c for c in changes if c[:2] != what[:2]]
        changes.append(what)

    def bad_link(self, link, walker):
        return (link.ts >= walker.size or link.choff >= self.hop_len
                or 8 <= link.nbr <= 14)

    def fail(self, sf, target):
        walker = self.walkers[sf]
        walker.active = False
        walker.restart = False
        self.errors.add((target, sf))
        # The error drops any change of the slotframe still pending, so tests
        # must not change it between the walk and the prefetch of the error
        for changes in self.changes.values():
            changes[:] = [c for c in changes if c[:2] != ("sf", sf)]
        if walker.swap_from is not None:
            walker.bank ^= 1
            walker.swap_from = None

    def walk(self, target):
        """Candidates of slot target per slotframe, as (link, hop index)."""
        for what in self.changes.pop(target, []):
            if what[0] == "hop":
                self.hop_len = self.hop_cfg["len"]
                self.hop = target % self.hop_len if 1 <= self.hop_len <= 16 else 0
            else:
                _, sf, enable = what
                walker = self.walkers[sf]
                frame = self.frames[sf]
                walker.active = enable
                walker.restart = enable
                walker.size = frame.size
                walker.count = target % frame.size if frame.size else 0
        result = []
        for sf, walker in enumerate(self.walkers):
            frame = self.frames[sf]
            cands = []
            result.append(cands)
            if walker.swap_from is not None and walker.swap_from <= target and (
                    not walker.active or walker.count == 0):
                walker.bank ^= 1
                walker.swap_from = None
            if not walker.active:
                continue
            links = frame.banks[walker.bank]
            n = frame.counts[walker.bank]
            idx = frame.start_index
            if (not 1 <= self.hop_len <= 16 or walker.size == 0 or n > 32
                    or (walker.restart and idx > n)):
                self.fail(sf, target)
                continue
            c = walker.count
            if walker.restart:
                walker.restart = False
                if idx > 0:
                    before = links[idx - 1]
                    if self.bad_link(before, walker) or before.ts >= c:
                        self.fail(sf, target)
                        continue
                walker.ptr = idx
            failed = False
            while walker.ptr < n:
                link = links[walker.ptr]
                if (self.bad_link(link, walker) or link.ts < c
                        or (link.ts == c and len(cands) == CAND_MAX)):
                    failed = True
                    break
                if link.ts != c:
                    break
                cands.append((link, (self.hop + link.choff) % self.hop_len))
                walker.ptr += 1
            if failed:
                cands.clear()
                self.fail(sf, target)
                continue
            walker.count = (c + 1) % walker.size
            if walker.count == 0:
                walker.ptr = 0
        if 1 <= self.hop_len <= 16:
            self.hop = (self.hop + 1) % self.hop_len
        self.walks[target] = result
        return result

    def candidates(self, target):
        while self.next_walk <= target:
            self.walk(self.next_walk)
            self.next_walk += 1
        return self.walks[target]

    def countdown(self, target):
        """Queues (bit 8 for broadcast) that the shared TX candidates of target serve."""
        mask = 0
        for cands in self.candidates(target):
            for link, _ in cands:
                if link.tx and link.shared:
                    mask |= 0x1FF if link.nbr == NBR_ANY else 1 << link.nbr
        return mask

    def sync_candidate(self, target):
        """Whether a candidate of target has the TX and SYNC options."""
        return int(any(link.tx and link.sync for cands in self.candidates(target)
                       for link, _ in cands))

    def pick(self, target, offer):
        ready, window_zero, tsu = offer
        entries = [(sf, link, hop) for sf, cands in enumerate(self.candidates(target))
                   for link, hop in cands]

        def has_frame(link):
            served = range(9) if link.nbr == NBR_ANY else [link.nbr]
            host = any(ready >> i & 1 and (not link.shared or window_zero >> i & 1)
                       for i in served)
            return link.tx and (host or (link.sync and tsu))

        for rank in (lambda l: has_frame(l), lambda l: l.rx, lambda l: True):
            for sf, link, hop in entries:
                if rank(link):
                    return sf, link, hop
        return None


class Bench:
    """Clock, network time, RAM, commands and a per-cycle monitor."""

    def __init__(self, dut, seed=1, us_ticks=1, length=700, prefetch=150, stall=0.3,
                 slow_time=0.1, fast_time=0.05):
        self.dut = dut
        self.rng = random.Random(seed)
        self.now = 0
        self.us_ticks = us_ticks
        self.length = length
        self.prefetch = prefetch
        self.stall = stall
        self.slow_time = slow_time
        self.fast_time = fast_time
        self.pulses = {}
        self.held = []
        self.hooks = []
        self.frames = [Frame(1), Frame(1)]
        self.hop = {"len": 1, "list": [0] * 16}
        self.model = None
        self.offer = (0, 0, 0)
        self.offer_mode = "random"
        self.nt_prev = 0
        self.nt_prev2 = 0
        self.ready_prev = 0
        self.ready_prev2 = 0
        self.next_start = None
        self.first_prefetch_done = False
        self.start_asn = 0
        self.run_cycle = None
        self.ready_cycle = None
        self.slot_starts = []
        self.prefetches = []
        self.errors = []
        self.events = []
        self.walk_reads = []
        self.last_slot_cycle = None
        self.change_in_start = False
        self.failures = []

    # Start and drive

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, TICK_NS, unit="ns").start())
        for name in ("rst_n", "nt_advance", "nt_load", "nt_value", "cmd_run", "cmd_stop",
                     "cmd_enable_write", "cmd_size_write", "cmd_swap", "cmd_hop_len_write",
                     "offer_ready", "offer_window_zero", "offer_tsu_eligible", "ram_write",
                     "ram_addr", "ram_data", "grant_stall", "instant_valid", "instant_base",
                     "instant_offset", "instant_bytes", "instant_lead", "tx_lead",
                     "tx_lead_cca", "tx_offset", "rx_wait", "start_asn", "start_time"):
            getattr(dut, name).value = 0
        dut.sync.value = 1
        dut.us_ticks.value = self.us_ticks
        dut.byte_ticks.value = 16
        dut.ts_length.value = self.length
        dut.prefetch.value = self.prefetch
        self.apply_config(now=True)
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        dut.nt_advance.value = 1

    def apply_config(self, now=False):
        write = (lambda name, value: setattr(getattr(self.dut, name), "value", value)) if now \
            else self.set
        size = enable = count0 = count1 = index = 0
        for sf, frame in enumerate(self.frames):
            size |= frame.size << (16 * sf)
            enable |= int(frame.enable) << sf
            count0 |= frame.counts[0] << (6 * sf)
            count1 |= frame.counts[1] << (6 * sf)
            index |= frame.start_index << (6 * sf)
        write("sf_size", size)
        write("sf_enable", enable)
        write("sf_count0", count0)
        write("sf_count1", count1)
        write("sf_start_index", index)
        write("hop_len", self.hop["len"])
        write("hop_list", sum(ch << (4 * i) for i, ch in enumerate(self.hop["list"])))

    async def write_ram(self, addr, data):
        self.pulse("ram_write", 1)
        self.pulse("ram_addr", addr, clear=False)
        self.pulse("ram_data", data, clear=False)
        await self.cycles(1)

    async def write_bank(self, sf, bank, links):
        """Write a bank and its count through the RAM model."""
        for i, link in enumerate(links):
            await self.write_ram(LINK_BASE + 64 * sf + 32 * bank + i, link.word())
        self.frames[sf].banks[bank] = list(links)
        self.frames[sf].counts[bank] = len(links)
        self.apply_config()

    def pulse(self, name, value=1, clear=True, hook=None):
        """Drive a signal in the next cycle, for one cycle unless clear is False."""
        self.pulses.setdefault(self.now, []).append((name, value, clear))
        if hook:
            self.hooks.append((self.now, hook))

    def set(self, name, value):
        """Drive a level from the next cycle on."""
        self.pulse(name, value, clear=False)

    def fail(self, message):
        self.failures.append(f"cycle {self.now}: {message}")
        self.dut._log.error(message)

    def draw_offer(self):
        if self.offer_mode == "random":
            self.offer = (self.rng.getrandbits(9), self.rng.getrandbits(9), self.rng.getrandbits(1))
        return self.offer

    async def cycles(self, count):
        for _ in range(count):
            await self.cycle()

    async def cycle(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        for name in self.held:
            getattr(dut, name).value = 0
        self.held = []
        for name, value, clear in self.pulses.pop(self.now, []):
            getattr(dut, name).value = value
            if clear:
                self.held.append(name)
        roll = self.rng.random()
        dut.nt_advance.value = 0 if roll < self.slow_time else (2 if roll > 1 - self.fast_time else 1)
        dut.grant_stall.value = int(self.rng.random() < self.stall)
        ready, window_zero, tsu = self.draw_offer()
        dut.offer_ready.value = ready
        dut.offer_window_zero.value = window_zero
        dut.offer_tsu_eligible.value = tsu
        await ReadOnly()
        self.monitor()
        for when, hook in [h for h in self.hooks if h[0] == self.now]:
            hook()
        self.hooks = [h for h in self.hooks if h[0] != self.now]
        self.now += 1

    # Monitor

    def monitor(self):
        dut = self.dut
        nt = int(dut.network_time.value)
        step = int(dut.step.value)
        ready = int(dut.ready.value)
        running = int(dut.running.value)
        pending = int(dut.pending.value)
        self.live = (running, pending)
        self.asn = int(dut.asn.value)
        ev_start = int(dut.ev_slot_start.value)
        ev_prefetch = int(dut.ev_prefetch.value)
        self.ev_start = ev_start
        self.sf_active = int(dut.sf_active.value)
        if ready and not self.ready_prev and self.ready_cycle is None:
            self.ready_cycle = self.now
        for name in ("ev_time_lost", "ev_stopped", "ev_started", "ev_start_late",
                     "ev_run_refused", "ev_sync_lost", "ev_lost_regs"):
            if int(getattr(dut, name).value):
                self.events.append((self.now, name))
        error = int(dut.sched_error.value)
        for sf in range(2):
            if error >> sf & 1:
                target = self.asn + 1 if running else self.asn
                self.errors.append((target, sf))
        if int(dut.mem_valid.value) and int(dut.mem_grant.value):
            self.walk_reads.append((self.now, int(dut.mem_addr.value)))
        if ev_start:
            self.check_slot_start(nt, pending)
        if ev_prefetch:
            self.check_prefetch(nt, running, pending, ready)
        elif (int(dut.cell_valid.value) or int(dut.cell_countdown.value)
              or int(dut.cell_sync_candidate.value)):
            self.fail("cell valid or countdown outside a prefetch cycle")
        self.nt_prev2 = self.nt_prev
        self.nt_prev = nt
        self.ready_prev2 = self.ready_prev
        self.ready_prev = ready
        self.step = step

    def check_slot_start(self, nt, pending):
        expected = self.next_start
        if expected is None or not reached(nt, expected) or reached(self.nt_prev, expected):
            self.fail(f"slot start at nt {nt} (previous {self.nt_prev}), expected {expected}")
        self.slot_starts.append((self.now, self.asn if not pending else self.start_asn, nt))
        self.next_start = (expected + self.us_ticks * self.length) % NT_MOD
        self.last_slot_cycle = self.now

    def check_prefetch(self, nt, running, pending, ready):
        # P is the cycle after c, the first cycle in which nt has reached the
        # instant (or, for the first prefetch, in which the scheduler is ready)
        target = self.asn + 1 if running else self.asn
        instant = (self.next_start - self.us_ticks * self.prefetch) % NT_MOD
        first_at_ready = pending and self.ready_prev and self.ready_prev2 == 0
        if not reached(self.nt_prev, instant) or (reached(self.nt_prev2, instant)
                                                  and not first_at_ready):
            self.fail(f"prefetch at nt {nt} (before {self.nt_prev}, {self.nt_prev2}), "
                      f"instant {instant}")
        if not ready:
            self.fail("prefetch before the scheduler is ready")
        got = self.read_cell()
        want = self.model.pick(target, self.offer)
        if want is None:
            want_cell = None
        else:
            sf, link, hop = want
            want_cell = (sf, int(link.tx), int(link.rx), int(link.shared), int(link.sync),
                         link.nbr, self.hop["list"][hop])
        self.prefetches.append((self.now, target, got, want_cell))
        if got != want_cell:
            self.fail(f"slot {target}: cell {got}, expected {want_cell} offer {self.offer}")
        countdown = int(self.dut.cell_countdown.value)
        if countdown != self.model.countdown(target):
            self.fail(f"slot {target}: countdown {countdown:#x}, "
                      f"expected {self.model.countdown(target):#x}")
        sync = int(self.dut.cell_sync_candidate.value)
        if sync != self.model.sync_candidate(target):
            self.fail(f"slot {target}: SYNC TX candidate {sync}, "
                      f"expected {self.model.sync_candidate(target)}")

    def read_cell(self):
        dut = self.dut
        if not int(dut.cell_valid.value):
            return None
        return (int(dut.cell_slotframe.value), int(dut.cell_tx.value), int(dut.cell_rx.value),
                int(dut.cell_shared.value), int(dut.cell_sync.value),
                int(dut.cell_neighbor.value), int(dut.cell_channel.value))

    # Schedule commands

    async def run(self, start_asn, lead=2000):
        """Start with START_TIME lead ticks ahead of nt in the command cycle.

        The lead is exact while nt advances one tick a cycle.
        """
        self.start_asn = start_asn
        self.model = ScheduleModel(self.frames, self.hop)
        # The command reaches slot three cycles after the last sampled one
        start_time = (self.nt_prev + 3 + lead) % NT_MOD
        self.set("start_asn", start_asn)
        self.set("start_time", start_time)
        await self.cycles(2)

        def started():
            self.run_cycle = self.now
            self.next_start = start_time
            self.model.start(start_asn)

        self.pulse("cmd_run", hook=started)
        await self.cycles(1)
        return start_time

    def change(self, kind, sf=0, value=None):
        """Write SIZE, ENABLE or HOP_LEN while running; the model takes A at the command cycle."""
        if kind == "size":
            self.frames[sf].size = value
            name = "cmd_size_write"
        elif kind == "enable":
            self.frames[sf].enable = value
            name = "cmd_enable_write"
        else:
            self.hop["len"] = value
            name = "cmd_hop_len_write"
        self.apply_config()

        def taken():
            running, _ = self.live
            self.change_in_start = bool(self.ev_start)
            if not running:
                return
            slot = self.asn + 1 if self.ev_start else self.asn
            if kind == "hop":
                self.model.change(slot + 2, ("hop",))
            elif kind == "size":
                self.model.change(slot + 2, ("sf", sf, self.model_enable(sf, slot)))
            elif self.frames[sf].enable != (self.sf_active >> sf & 1):
                self.model.change(slot + 2, ("sf", sf, self.frames[sf].enable))

        self.pulse(name, (1 << sf) if kind != "hop" else 1, hook=taken)

    def model_enable(self, sf, slot):
        """Enable wanted by a resize: that of the latest change, else the walker's state."""
        for target in sorted(self.model.changes):
            for what in self.model.changes[target]:
                if what[:2] == ("sf", sf):
                    return what[2]
        return self.frames[sf].enable and self.model.walkers[sf].active

    def swap(self, sf):
        """Request a swap in the cycle after a slot start, before the walk begins."""

        def taken():
            self.model.walkers[sf].swap_from = self.asn + 1

        self.pulse("cmd_swap", 1 << sf, hook=taken)

    async def wait_prefetch(self, limit=100000):
        for _ in range(limit):
            await self.cycle()
            if self.prefetches and self.prefetches[-1][0] == self.now - 1:
                return
        raise AssertionError("no prefetch")

    async def wait_slot_start(self, limit=100000):
        for _ in range(limit):
            await self.cycle()
            if self.ev_start:
                return
        raise AssertionError("no slot start")

    async def slots(self, count):
        for _ in range(count):
            await self.wait_slot_start()

    def check(self, last_target=None):
        """Compare errors with the model and raise on any failure."""
        if last_target is None:
            last_target = max((p[1] for p in self.prefetches), default=self.start_asn)
        self.model.candidates(last_target)
        want = {e for e in self.model.errors if e[0] <= last_target}
        got = {e for e in self.errors if e[0] <= last_target}
        if want != got:
            self.fail(f"errors {sorted(got)}, expected {sorted(want)}")
        assert not self.failures, "\n".join(self.failures[:10])


def hop_config(bench, length, seed=0):
    rng = random.Random(seed)
    bench.hop["len"] = length
    bench.hop["list"] = [rng.randrange(16) for _ in range(16)]
    bench.apply_config()


def random_links(rng, size, count, hop_len, max_same=CAND_MAX):
    """A sorted list with at most max_same links on one offset."""
    offsets = []
    count = min(count, size * max_same)
    while len(offsets) < count:
        ts = rng.randrange(size)
        if offsets.count(ts) < max_same:
            offsets.append(ts)
    links = []
    for ts in sorted(offsets):
        kind = rng.random()
        links.append(Link(ts, rng.randrange(hop_len), tx=kind < 0.6, rx=kind > 0.3,
                          shared=rng.random() < 0.3, sync=rng.random() < 0.2,
                          nbr=rng.choice([0, 1, 2, 3, 4, 5, 6, 7, NBR_ANY])))
    return links


def start_index(links, counter):
    for i, link in enumerate(links):
        if link.ts >= counter:
            return i
    return len(links)


@cocotb.test()
async def test_walk_basic(dut):
    """Two slotframes with shared offsets, random offers, stalls and time advance."""
    bench = Bench(dut, seed=11)
    await bench.start()
    sf0 = [Link(0, 1, tx=True, nbr=2), Link(2, 0, rx=True), Link(2, 2, tx=True, shared=True,
                                                                  nbr=NBR_ANY),
           Link(5, 3, tx=True, rx=True, sync=True, nbr=0)]
    sf1 = [Link(1, 0, rx=True), Link(3, 1, tx=True, nbr=5), Link(3, 2, tx=True, sync=True,
                                                                  nbr=NBR_ANY),
           Link(3, 3, rx=True), Link(8, 0, tx=True, rx=True, shared=True, nbr=1)]
    hop_config(bench, 4, seed=3)
    start_asn = 1_000_003
    bench.frames[0] = Frame(7, sf0, start_index=start_index(sf0, start_asn % 7))
    bench.frames[1] = Frame(11, sf1, start_index=start_index(sf1, start_asn % 11))
    await bench.write_bank(0, 0, sf0)
    await bench.write_bank(1, 0, sf1)
    await bench.run(start_asn)
    await bench.slots(30)
    dut._log.info("%d slots, %d prefetches, setup in %s cycles", len(bench.slot_starts),
                  len(bench.prefetches), bench.ready_cycle - bench.run_cycle)
    if bench.ready_cycle is None or bench.ready_cycle - bench.run_cycle > SETUP_LIMIT:
        bench.fail(f"setup took {bench.ready_cycle} - {bench.run_cycle} cycles")
    if len(bench.prefetches) < 30:
        bench.fail("too few prefetches")
    bench.check()


@cocotb.test()
async def test_walk_timing(dut):
    """The walk of the next slot raises its first read 192 cycles after the slot start."""
    bench = Bench(dut, seed=5, stall=0.0, slow_time=0.0, fast_time=0.0)
    await bench.start()
    links = [Link(i, 0, rx=True) for i in range(0, 6)]
    bench.frames[0] = Frame(6, links, start_index=0)
    bench.frames[1] = Frame(1, enable=False)
    await bench.write_bank(0, 0, links)
    await bench.run(60)
    await bench.slots(4)
    for cycle, _, _ in bench.slot_starts[:-1]:
        reads = [r for r in bench.walk_reads if r[0] > cycle]
        if not reads or reads[0][0] != cycle + WALK_DELAY:
            bench.fail(f"first walk read at {reads[0][0] if reads else None}, slot at {cycle}")
        spacing = [b[0] - a[0] for a, b in zip(reads, reads[1:]) if b[0] - a[0] < 50]
        if spacing and min(spacing) < 4:
            bench.fail(f"reads {spacing} cycles apart")
    bench.check()


@cocotb.test()
async def test_prefetch_cycle(dut):
    """The prefetch comes in c + 1; a stop in c withdraws it, a stop in P does not, a step in P does."""
    bench = Bench(dut, seed=16, stall=0.0, slow_time=0.0, fast_time=0.0)
    await bench.start()
    links = [Link(0, 0, tx=True, nbr=NBR_ANY)]
    bench.frames[0] = Frame(1, links)
    bench.frames[1] = Frame(1, enable=False)
    await bench.write_bank(0, 0, links)

    async def near_prefetch(cycles_before_c):
        """Return with the next pulse landing that many cycles before c (-1 is P)."""
        await bench.wait_slot_start()
        instant = (bench.next_start - bench.us_ticks * bench.prefetch) % NT_MOD
        await bench.cycles(signed48(instant - bench.nt_prev) - 1 - cycles_before_c)
        return bench.now

    async def stopped_after(cycles):
        for _ in range(cycles):
            await bench.cycle()
            if not any(bench.live):
                return True
        return False

    dut._log.info("stop command in c")
    await bench.run(30)
    await bench.slots(2)
    c = await near_prefetch(0)
    count = len(bench.prefetches)
    bench.pulse("cmd_stop")
    if not await stopped_after(bench.length + 10):
        bench.fail("the schedule did not stop at the slot end")
    if len(bench.prefetches) != count:
        bench.fail(f"prefetch at {bench.prefetches[count:]} after a stop in c = {c}")

    dut._log.info("stop command in P")
    await bench.cycles(20)
    await bench.run(40)
    await bench.slots(2)
    p = await near_prefetch(-1)
    count = len(bench.prefetches)
    bench.pulse("cmd_stop")
    if not await stopped_after(bench.length + 10):
        bench.fail("the schedule did not stop at the slot end")
    if [cycle for cycle, *_ in bench.prefetches[count:]] != [p]:
        bench.fail(f"prefetches {bench.prefetches[count:]} with a stop in P = {p}")

    dut._log.info("step in P")
    await bench.cycles(20)
    await bench.run(50)
    await bench.slots(2)
    c = await near_prefetch(0)
    count = len(bench.prefetches)
    bench.events = []
    bench.pulse("nt_load")
    bench.pulse("nt_value", (bench.nt_prev + 2) % NT_MOD, clear=False)
    await bench.cycles(3)
    if (c + 1, "ev_time_lost") not in bench.events or len(bench.prefetches) != count:
        bench.fail(f"step in P = {c + 1}: events {bench.events}, "
                   f"prefetches {bench.prefetches[count:]}")
    bench.check()


@cocotb.test()
async def test_start_index_middle(dut):
    """Start at counter 50 of size 101, with links at 0, 10, 40 and 70."""
    bench = Bench(dut, seed=6, length=600, prefetch=100)
    await bench.start()
    links = [Link(0, 0, rx=True), Link(10, 0, tx=True, nbr=1), Link(40, 0, rx=True),
             Link(70, 0, tx=True, rx=True, nbr=NBR_ANY)]
    hop_config(bench, 1)
    bench.frames[0] = Frame(101, links, start_index=3)
    bench.frames[1] = Frame(3, [Link(0, 0, rx=True)], start_index=1)
    await bench.write_bank(0, 0, links)
    await bench.write_bank(1, 0, bench.frames[1].banks[0])
    await bench.run(1_000_051)
    await bench.slots(25)
    if bench.errors:
        bench.fail(f"unexpected errors {bench.errors}")
    bench.check()


@cocotb.test()
async def test_start_index_wrong(dut):
    """A wrong start index stops its slotframe only."""
    bench = Bench(dut, seed=7, length=600, prefetch=100)
    await bench.start()
    links = [Link(0, 0, rx=True), Link(10, 0, rx=True), Link(40, 0, rx=True),
             Link(70, 0, rx=True)]
    other = [Link(0, 0, tx=True, nbr=3), Link(1, 0, rx=True)]
    hop_config(bench, 2)
    bench.frames[0] = Frame(101, links, start_index=2)
    bench.frames[1] = Frame(2, other, start_index=1)
    await bench.write_bank(0, 0, links)
    await bench.write_bank(1, 0, other)
    await bench.run(1_000_051)
    await bench.slots(8)
    if (1_000_051, 0) not in bench.errors or any(sf == 1 for _, sf in bench.errors):
        bench.fail(f"errors {bench.errors}")
    if int(dut.sf_active.value) != 0b10:
        bench.fail("slotframe 1 is not the only one running")
    bench.check()


@cocotb.test()
async def test_start_index_ends(dut):
    """Index rules at the list ends: index 0, the count up to 32, above the count, empty."""
    cases = [
        # (links, size, asn, index, error)
        ([Link(2, rx=True), Link(5, rx=True)], 10, 107, 0, True),
        ([Link(2, rx=True), Link(5, rx=True)], 10, 107, 2, False),
        ([Link(2, rx=True), Link(5, rx=True)], 10, 104, 0, True),
        ([Link(2, rx=True), Link(5, rx=True)], 10, 104, 3, True),
        ([Link(2, rx=True), Link(5, rx=True)], 10, 102, 0, False),
        ([Link(2, rx=True), Link(5, rx=True)], 10, 103, 1, False),
        ([Link(2, rx=True), Link(5, rx=True)], 10, 102, 1, True),
        ([], 10, 104, 0, False),
        ([], 10, 104, 1, True),
        ([Link(i, rx=True) for i in range(32)], 40, 35, 0, True),
        ([Link(i, rx=True) for i in range(32)], 40, 35, 32, False),
        ([Link(i, rx=True) for i in range(32)], 40, 35, 33, True),
        ([Link(i, rx=True) for i in range(32)], 40, 31, 31, False),
        ([Link(i, rx=True) for i in range(32)], 100, 50, 32, False),
    ]
    bench = Bench(dut, seed=8, length=600, prefetch=100)
    await bench.start()
    hop_config(bench, 1)
    for links, size, asn, index, error in cases:
        dut._log.info("links %s size %d asn %d index %d", links, size, asn, index)
        bench.frames[0] = Frame(size, links, start_index=index)
        bench.frames[1] = Frame(1, enable=False)
        await bench.write_bank(0, 0, links)
        bench.errors = []
        await bench.run(asn)
        await bench.slots(14)
        got = (asn, 0) in bench.errors
        if got != error:
            bench.fail(f"index {index} at counter {asn % size}: error {got}, expected {error}")
        bench.check()
        bench.pulse("cmd_stop")
        await bench.cycles(2 * bench.length)
        bench.prefetches = []
        bench.slot_starts = []


@cocotb.test()
async def test_range_errors(dut):
    """Offset at the size, channel offset at L, neighbor 9, unsorted and too many links."""
    cases = [
        [Link(0, rx=True), Link(3, rx=True), Link(6, rx=True)],
        [Link(0, rx=True), Link(2, 3, rx=True)],
        [Link(0, rx=True), Link(1, tx=True, nbr=9)],
        [Link(0, rx=True), Link(4, rx=True), Link(2, rx=True)],
        [Link(0, rx=True)] + [Link(1, rx=True)] * (CAND_MAX + 1),
        [Link(0, rx=True)] + [Link(1, rx=True)] * CAND_MAX + [Link(2, tx=True, nbr=NBR_ANY)],
    ]
    bench = Bench(dut, seed=9, length=600, prefetch=100)
    await bench.start()
    hop_config(bench, 3, seed=1)
    good = [Link(0, 1, tx=True, nbr=NBR_ANY), Link(1, 2, rx=True)]
    for links in cases:
        dut._log.info("links %s", links)
        bench.frames[0] = Frame(6, links, start_index=0)
        bench.frames[1] = Frame(2, good, start_index=0)
        await bench.write_bank(0, 0, links)
        await bench.write_bank(1, 0, good)
        bench.errors = []
        await bench.run(600)
        await bench.slots(10)
        bench.check()
        if any(sf == 1 for _, sf in bench.errors):
            bench.fail("slotframe 1 stopped")
        bench.pulse("cmd_stop")
        await bench.cycles(2 * bench.length)
        bench.prefetches = []
        bench.slot_starts = []


@cocotb.test()
async def test_priority(dut):
    """TX with a frame beats RX, slotframe 0 beats 1, and the TSU frame rides SYNC TX links."""
    bench = Bench(dut, seed=10, stall=0.5)
    await bench.start()
    sf0 = [Link(0, 0, rx=True), Link(0, 1, tx=True, nbr=3), Link(1, 0, tx=True, sync=True,
                                                                 nbr=NBR_ANY),
           Link(2, 0, tx=True, shared=True, nbr=NBR_ANY), Link(3, 0, tx=True, nbr=7)]
    sf1 = [Link(0, 2, tx=True, nbr=NBR_ANY), Link(1, 1, rx=True), Link(2, 3, rx=True),
           Link(3, 0, tx=True, shared=True, nbr=7)]
    hop_config(bench, 5, seed=4)
    bench.frames[0] = Frame(4, sf0, start_index=0)
    bench.frames[1] = Frame(4, sf1, start_index=0)
    await bench.write_bank(0, 0, sf0)
    await bench.write_bank(1, 0, sf1)
    bench.offer_mode = "fixed"
    offers = [(0, 0, 0), (1 << 3, 0, 0), (1 << 8, 0, 1), (1 << 7, 1 << 7, 0),
              (0x1FF, 0, 0), (1 << 7, 0, 0)]
    bench.offer = offers[0]
    await bench.run(400)
    for i in range(24):
        await bench.wait_slot_start()
        bench.offer = offers[i % len(offers)]
    bench.check()


@cocotb.test()
async def test_countdown_candidates(dut):
    """Every shared TX candidate asks for its countdown, whichever cell is chosen."""
    bench = Bench(dut, seed=17)
    await bench.start()
    sf0 = [Link(0, 0, rx=True), Link(1, 0, tx=True, nbr=2), Link(1, 1, tx=True, shared=True,
                                                                  nbr=5)]
    sf1 = [Link(0, 1, tx=True, shared=True, nbr=NBR_ANY), Link(1, 0, tx=True, shared=True,
                                                                nbr=5)]
    hop_config(bench, 2, seed=7)
    bench.frames[0] = Frame(2, sf0, start_index=0)
    bench.frames[1] = Frame(2, sf1, start_index=0)
    await bench.write_bank(0, 0, sf0)
    await bench.write_bank(1, 0, sf1)
    bench.offer_mode = "fixed"
    bench.offer = (0, 0, 0)
    await bench.run(200)
    await bench.slots(8)
    # The monitor compares every countdown with the model; here the cell of
    # counter 0 is the RX link while the shared link to 15 counts down all
    rx_slots = [p for p in bench.prefetches if p[1] % 2 == 0]
    dut._log.info("cells of counter 0: %s", [p[2] for p in rx_slots])
    if not rx_slots or any(p[2] is None or not p[2][2] for p in rx_slots):
        bench.fail(f"counter 0 did not choose the RX link: {rx_slots}")
    bench.check()


@cocotb.test()
async def test_bank_swap(dut):
    """A swap takes effect at the walk for counter 0, with the new bank's count."""
    bench = Bench(dut, seed=12)
    await bench.start()
    bank0 = [Link(1, 0, rx=True), Link(3, 0, tx=True, nbr=2)]
    bank1 = [Link(0, 0, tx=True, nbr=NBR_ANY), Link(2, 0, rx=True), Link(4, 0, rx=True)]
    hop_config(bench, 3, seed=5)
    bench.frames[0] = Frame(5, bank0, start_index=start_index(bank0, 702 % 5))
    bench.frames[1] = Frame(1, enable=False)
    await bench.write_bank(0, 0, bank0)
    await bench.write_bank(0, 1, bank1)
    await bench.run(702)
    await bench.slots(3)
    bench.swap(0)
    await bench.cycles(2)
    if not int(dut.sf_swap_pending.value) & 1:
        bench.fail("swap not pending")
    await bench.slots(12)
    if int(dut.sf_bank.value) & 1 != 1 or int(dut.sf_swap_pending.value) & 1:
        bench.fail("bank 1 not active")
    bench.check()


@cocotb.test()
async def test_change_running(dut):
    """Enable, resize and an L change take effect at slot A + 2."""
    bench = Bench(dut, seed=13)
    await bench.start()
    rng = random.Random(13)
    hop_config(bench, 4, seed=6)
    sf0 = random_links(rng, 9, 7, 4)
    sf1 = random_links(rng, 13, 9, 4)
    start = 1_000_050
    bench.frames[0] = Frame(9, sf0, start_index=start_index(sf0, start % 9))
    bench.frames[1] = Frame(13, sf1, enable=False)
    await bench.write_bank(0, 0, sf0)
    await bench.write_bank(1, 0, sf1)
    await bench.run(start)
    await bench.slots(3)

    # Enable slotframe 1 with the index of its first slot
    # In the cycle after a slot start the sampled ASN is still the old one.
    bench.frames[1].start_index = start_index(sf1, (bench.asn + 3) % 13)
    bench.change("enable", 1, True)
    await bench.slots(6)

    # Resize slotframe 0 after the prefetch, when the walk of the next slot is over
    await bench.wait_prefetch()
    new0 = [l for l in sf0 if l.ts < 7]
    bench.frames[0].banks[0] = new0
    bench.frames[0].counts[0] = len(new0)
    target = bench.asn + 2
    bench.frames[0].start_index = start_index(new0, target % 7)
    bench.apply_config()
    bench.change("size", 0, 7)
    await bench.slots(6)

    # Change L in the slot start cycle, with nt advancing one tick a cycle
    await bench.wait_slot_start()
    bench.slow_time = bench.fast_time = 0.0
    await bench.cycles(5)
    await bench.cycles(signed48(bench.next_start - bench.nt_prev) - 1)
    bench.change("hop", value=3)
    for frame in bench.frames:
        for link in frame.banks[0]:
            link.choff %= 3
    await bench.write_bank(0, 0, bench.frames[0].banks[0])
    await bench.write_bank(1, 0, bench.frames[1].banks[0])
    if not bench.change_in_start:
        bench.fail("the L change did not reach the scheduler in a slot start cycle")
    await bench.slots(8)

    # Disable slotframe 0
    bench.change("enable", 0, False)
    await bench.slots(5)
    if int(dut.sf_active.value) != 0b10:
        bench.fail("slotframe 0 still running")
    bench.check()


@cocotb.test()
async def test_error_drops_change(dut):
    """A walk error stops its slotframe for good, though a resize was pending."""
    bench = Bench(dut, seed=17, stall=0.0)
    await bench.start()
    links = [Link(ts, 0, rx=True) for ts in range(8)]
    bench.frames[0] = Frame(2, links[:2], start_index=0)
    bench.frames[1] = Frame(1, enable=False)
    await bench.write_bank(0, 0, links[:2])
    await bench.run(40)
    await bench.slots(2)

    # Grow the active bank and the size in an even slot A, so the walk for
    # A + 1 reads link 2 at the old size
    await bench.wait_slot_start()
    if bench.asn % 2 == 0:
        await bench.wait_slot_start()
    await bench.cycles(1)
    slot = bench.asn
    dut._log.info("resize in slot %d", slot)
    await bench.write_bank(0, 0, links)
    bench.frames[0].start_index = (slot + 2) % 8
    bench.apply_config()
    bench.change("size", 0, 8)
    await bench.wait_prefetch()
    if (slot + 1, 0) not in bench.errors:
        bench.fail(f"no error in the walk for slot {slot + 1}: {bench.errors}")
    await bench.slots(4)
    if int(dut.sf_active.value) & 1:
        bench.fail("the pending resize started the slotframe again")

    # A write of ENABLE 0 matches SF_ACTIVE and changes nothing
    bench.change("enable", 0, False)
    await bench.slots(3)
    if int(dut.sf_active.value) & 1:
        bench.fail("slotframe 0 runs after ENABLE 0")

    # A write of ENABLE 1 is an enable and restarts it at A + 2
    await bench.wait_slot_start()
    await bench.cycles(1)
    bench.frames[0].start_index = (bench.asn + 2) % 8
    bench.change("enable", 0, True)
    await bench.slots(6)
    if not int(dut.sf_active.value) & 1:
        bench.fail("ENABLE 1 did not restart slotframe 0")
    bench.check()


@cocotb.test()
async def test_start_after_stop(dut):
    """A start command right after a stop is refused or checked against START_TIME."""
    bench = Bench(dut, seed=18, length=3000, stall=0.0, slow_time=0.0, fast_time=0.0)
    await bench.start()
    links = [Link(0, 0, rx=True)]
    bench.frames[0] = Frame(1, links)
    bench.frames[1] = Frame(1, enable=False)
    await bench.write_bank(0, 0, links)

    async def start_in(cycle, start_time, outcome):
        """Give a start command in cycle; outcome is an event name, or None for a pending start."""
        await bench.cycles(cycle - bench.now)
        bench.start_asn = 90
        bench.next_start = start_time
        bench.model = ScheduleModel(bench.frames, bench.hop)
        bench.model.start(90)
        bench.pulse("cmd_run")
        await bench.cycles(4)
        got = [e for e in bench.events if e[0] >= cycle and e[1] in ("ev_start_late",
                                                                       "ev_run_refused")]
        pending = bool(int(dut.pending.value))
        want = [] if outcome is None else [(cycle, outcome)]
        if got != want or pending != (outcome is None):
            bench.fail(f"start in {cycle}: events {got}, pending {pending}, expected {want}")
        if pending:
            bench.pulse("cmd_stop")
            await bench.cycles(3)

    for runs_in, outcome in ((2, "ev_start_late"), (1, "ev_run_refused")):
        dut._log.info("step in c, START_TIME 6,500 ticks behind, start command in c + %d",
                      runs_in)
        start_time = await bench.run(90)
        while signed48(bench.nt_prev - start_time) < 5000:
            await bench.wait_slot_start()
        await bench.cycles(10)
        bench.events = []
        bench.pulse("nt_load")
        bench.pulse("nt_value", (bench.nt_prev + 502) % NT_MOD, clear=False)
        step = bench.now + 1
        await start_in(step + runs_in, start_time, outcome)
        if (step, "ev_time_lost") not in bench.events:
            bench.fail(f"no TIME_LOST in {step}: {bench.events}")
        await bench.cycles(20)

    for lead in (-4000, 2000):
        dut._log.info("stop at a slot end, START_TIME %+d ticks from it, start commands in "
                      "c + 1 and c + 2", lead)
        for runs_in, outcome in ((1, "ev_run_refused"),
                                 (2, "ev_start_late" if lead < 0 else None)):
            await bench.run(90)
            await bench.slots(2)
            start_time = (bench.next_start + lead) % NT_MOD
            bench.set("start_time", start_time)
            bench.events = []
            bench.pulse("cmd_stop")
            while not any(e[1] == "ev_stopped" for e in bench.events):
                await bench.cycle()
            end = bench.events[-1][0]
            await start_in(end + runs_in, start_time, outcome)
            await bench.cycles(20)

    dut._log.info("pending start cancelled in c, start command in c + 2")
    start_time = await bench.run(90, lead=2000)
    await bench.cycles(signed48(start_time - bench.nt_prev) - 1102)
    bench.pulse("cmd_stop")
    await start_in(bench.now + 2, start_time, None)
    assert not bench.failures, "\n".join(bench.failures[:10])


@cocotb.test()
async def test_random_schedules(dut):
    """Random lists, sizes and starts against the model."""
    bench = Bench(dut, seed=21, length=500, prefetch=120, stall=0.4)
    await bench.start()
    rng = random.Random(21)
    for trial in range(4):
        hop_len = rng.randint(1, 16)
        hop_config(bench, hop_len, seed=trial)
        asn = rng.randrange(1 << 40)
        for sf in range(2):
            size = rng.choice([1, 2, 3, 5, 8, 17, 101, 65535])
            links = random_links(rng, size, rng.randint(0, 20), hop_len)
            bench.frames[sf] = Frame(size, links, start_index=start_index(links, asn % size))
            await bench.write_bank(sf, 0, links)
        dut._log.info("trial %d asn %d sizes %s", trial, asn, [f.size for f in bench.frames])
        bench.errors = []
        await bench.run(asn)
        await bench.slots(20)
        bench.check()
        bench.pulse("cmd_stop")
        await bench.cycles(2 * bench.length)
        bench.prefetches = []
        bench.slot_starts = []


@cocotb.test()
async def test_start_and_stop(dut):
    """START_LEAD boundary, refusal, step while pending, RUN cleared and sync loss."""
    bench = Bench(dut, seed=14, stall=0.0, slow_time=0.0, fast_time=0.0)
    await bench.start()
    links = [Link(0, 0, rx=True)]
    bench.frames[0] = Frame(1, links)
    bench.frames[1] = Frame(1, enable=False)
    await bench.write_bank(0, 0, links)

    # With nt advancing one tick a cycle, START_TIME is lead - 1 ahead when RUN reaches slot
    bench.events = []
    await bench.run(10, lead=START_LEAD - 1)
    await bench.cycles(4)
    if (bench.run_cycle, "ev_start_late") not in bench.events:
        bench.fail(f"no START_LATE at lead {START_LEAD - 1}: {bench.events}")
    bench.events = []
    await bench.run(10, lead=START_LEAD)
    await bench.cycles(4)
    if bench.events or not int(dut.pending.value):
        bench.fail(f"start at lead {START_LEAD} not pending: {bench.events}")

    # A step while pending
    bench.pulse("nt_load", 1)
    bench.pulse("nt_value", bench.nt_prev + 100000, clear=False)
    await bench.cycles(3)
    if not any(e[1] == "ev_time_lost" for e in bench.events) or int(dut.pending.value):
        bench.fail(f"no TIME_LOST on a step while pending: {bench.events}")

    # Refused with the sync flag low
    bench.set("sync", 0)
    bench.events = []
    await bench.run(10)
    await bench.cycles(2)
    if not any(e[1] == "ev_run_refused" for e in bench.events):
        bench.fail("RUN not refused with the sync flag low")
    bench.set("sync", 1)

    # Run, lose sync, then clear RUN
    bench.events = []
    await bench.run(20)
    await bench.slots(2)
    bench.set("sync", 0)
    await bench.cycles(3)
    bench.set("sync", 1)
    if not any(e[1] == "ev_sync_lost" for e in bench.events):
        bench.fail("no SYNC_LOST")
    await bench.cycles(50)
    starts = len(bench.slot_starts)
    bench.pulse("cmd_stop")
    await bench.cycles(2 * bench.length)
    if len(bench.slot_starts) != starts or int(dut.running.value):
        bench.fail("slots went on after RUN was cleared")
    stops = [e for e in bench.events if e[1] == "ev_stopped"]
    if len(stops) != 1 or stops[0][0] > bench.slot_starts[-1][0] + bench.length + 2:
        bench.fail(f"stop not at the slot end: {stops}")
    assert not bench.failures, "\n".join(bench.failures[:10])


@cocotb.test()
async def test_instants(dut):
    """Instant values and fire cycles of the sequencer's instant service."""
    bench = Bench(dut, seed=15, stall=0.0)
    await bench.start()
    for name, value in (("tx_lead", 300), ("tx_lead_cca", 500), ("tx_offset", 2120),
                        ("rx_wait", 2200), ("us_ticks", 3), ("byte_ticks", 37)):
        bench.set(name, value)
    await bench.cycles(1)
    rng = random.Random(15)
    offsets = {2: 2120, 6: 2200, 10: bench.length, 0: 0, 1: 0}
    leads = {0: 0, 1: 300, 2: 500}
    for trial in range(40):
        base = (bench.nt_prev + rng.randint(-9000, 3000)) % NT_MOD
        offset = rng.choice(list(offsets))
        nbytes = rng.randrange(256)
        lead = rng.choice(list(leads))
        want = (base + 3 * offsets[offset] + 37 * nbytes - leads[lead]) % NT_MOD
        bench.set("instant_base", base)
        bench.set("instant_offset", offset)
        bench.set("instant_bytes", nbytes)
        bench.set("instant_lead", lead)
        bench.pulse("instant_valid")
        await bench.cycles(1)
        request = bench.now - 1
        fired = None
        previous = None
        for _ in range(20000):
            await bench.cycle()
            nt = int(dut.network_time.value)
            if int(dut.instant_fire.value):
                fired = (bench.now - 1, nt, previous)
                break
            previous = nt
        if fired is None:
            bench.fail(f"instant {want} never fired")
            continue
        value = int(dut.instant_value.value)
        cycle, nt, previous = fired
        if value != want:
            bench.fail(f"instant {value}, expected {want}")
        late = cycle - request
        if not reached(nt, want) or (late > 19 and reached(previous, want)) or late < 19:
            bench.fail(f"fire {late} cycles after the request at nt {nt}, instant {want}")
    assert not bench.failures, "\n".join(bench.failures[:10])
