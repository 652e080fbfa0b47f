"""Top-level cocotb tests of the TSCH schedule, start, scan, TSU frames and reset."""

import os
import random
from dataclasses import replace

import cocotb

from dv.model.tsch.frames import BEACON, DATA, build_frame, host_air_bytes
from dv.model.tsch.queue import NOT_SENT, SENT, Lfsr, TsuFrame, TxQueue, choose_cell, prefetch
from dv.model.tsch.regs import (
    DONE,
    LOCKED,
    OK,
    QUEUED,
    REGISTERS,
    START_LEAD,
    csma_word,
    hop_words,
    irq_mask,
    links_word,
    queue_word,
)
from dv.model.tsch.schedule import NT_MASK, Link, Slotframes, Walker, channel_of, signed48
from dv.tb.tsch_env import now_fs
from dv.tb.tsch_radio import TICK_FS
from test_tsch_cases import (
    ADDR,
    PAN,
    RX_LATENCY,
    EdgeLog,
    configure,
    first_cycle_reached,
    start_at_lead,
    start_env,
    template,
)

TIMEOUT = {"timeout_time": 60, "timeout_unit": "ms"}
HOST_OFFSET = 3600
NEIGHBORS = list(range(8)) + [15]
FREE_COMMAND = 1 << 31


# Helpers
class Soft:
    """Mismatches that let the rest of a test run; the test fails at the end if any were seen."""

    def __init__(self, log):
        self.log, self.failures = log, []

    def expect(self, condition, message):
        if not condition:
            self.log.error("mismatch: %s", message)
            self.failures.append(message)

    def check(self):
        assert not self.failures, "; ".join(self.failures)


def rise_edge(node, instant):
    """Edge that ends the first cycle of an output that instant controls."""
    return first_cycle_reached(node, instant) + 2


def prefetch_cycle(node, tmpl, begin_next):
    """Edge that ends the prefetch cycle P that plans the slot starting at begin_next."""
    return first_cycle_reached(node, (begin_next - tmpl.us_ticks * tmpl.prefetch) & NT_MASK) + 1


def start_index(links, counter):
    for index, link in enumerate(links):
        if link.timeslot >= counter:
            return index
    return len(links)


def random_links(rng, size, hop_len, options):
    links = []
    for offset in range(size):
        for _ in range(rng.choice([0, 0, 1, 1, 1, 2])):
            kind = rng.choice(options)
            links.append(Link(offset, rng.randrange(hop_len), tx="tx" in kind, rx="rx" in kind,
                              shared="shared" in kind, sync="sync" in kind, neighbor=rng.choice(NEIGHBORS)))
    return links


def status_irqs(status):
    from dv.model.tsch.regs import IRQ
    return [name for name, bit in IRQ.items() if status >> bit & 1]


async def stop_schedule(node, tmpl):
    """Clear RUN and wait for STATUS.RUNNING and PENDING to fall."""
    await node.write("RUN", 0)
    for _ in range(tmpl.slot_ticks // 16 + 200):
        if await node.read("STATUS") & 3 == 0:
            return
        await node.cycles(16)
    raise AssertionError(f"node {node.index}: schedule still running a slot after the stop")


class SlotRunner:
    """Runs a node's schedule slot by slot in step with the model and collects the expected events.

    The model plans each slot from the queue as it stands after the host
    actions of the slot before. Host actions run at slot start + HOST_OFFSET
    ticks, after any frame of the slot and well before its prefetch.
    """

    def __init__(self, node, tmpl, frames, queue, start_asn, start_time, bodies=None, tsu=None):
        self.node, self.tmpl, self.frames, self.queue = node, tmpl, frames, queue
        self.start_asn, self.start_time = start_asn, start_time
        self.bodies = bodies or {}
        self.tsu = tsu
        self.tsu_bytes = None
        self.tsu_ahead = 0
        self.rx_expected, self.tx_expected, self.tsu_events = [], [], []
        self.plans = []
        self.edges = EdgeLog(node)
        self.first_attempt = len(node.radio.attempts)

    def begin(self, asn):
        return self.tmpl.slot_start(self.start_time, self.start_asn, asn)

    def plan_slot(self):
        asn, candidates = self.frames.next_slot()
        plan, event = prefetch(candidates, self.queue, self.tsu)
        begin = self.begin(asn)
        node, tmpl = self.node, self.tmpl
        self.plans.append((asn, plan))
        if event == "refuse":
            self.tsu_events.append(("refuse", asn, prefetch_cycle(node, tmpl, begin) + 1))
            self.tsu = None
        if plan.kind == "rx":
            self.rx_expected.append((asn, rise_edge(node, tmpl.rx_open(begin)), plan.channel,
                                     rise_edge(node, tmpl.rx_close(begin))))
        elif plan.kind == "tx":
            cca = plan.link.shared and bool(node.values["CTRL"] >> 3 & 1)
            edge = rise_edge(node, tmpl.tx_valid(begin, cca))
            if plan.tsu:
                self.tsu_ahead += self.queue.frame_for(plan.link) is not None
                self.tx_expected.append((asn, edge, plan.channel, "tsu", self.tsu_bytes))
                self.tsu_events.append(("grant", asn, edge))
                self.tsu = None
            else:
                d = plan.descriptor
                body = self.bodies[d]
                self.tx_expected.append((asn, edge, plan.channel, d, host_air_bytes(body, len(body))))
                self.queue.outcome(d, SENT)
        return asn, plan

    def offer_tsu(self, air_bytes):
        """Offer a TSU frame now; the model draws its window."""
        self.tsu = TsuFrame.offer(self.queue.lfsr, self.queue.csma.sync_be)
        self.tsu_bytes = bytes(air_bytes)
        offer = self.node.tsu.offer(air_bytes)
        self.node.log.info("TSU frame offered, window %d", self.tsu.window)
        return offer

    async def run(self, slots, host=None):
        for _ in range(slots):
            asn, plan = self.plan_slot()
            await self.node.wait_nt(self.begin(asn), HOST_OFFSET)
            if host is not None:
                await host(self, asn, plan)
            self.node.log.info("ASN %#x: %s%s", asn, plan.kind,
                               "" if plan.kind == "idle" else f" on channel {plan.channel}, slotframe "
                               f"{plan.handle}, descriptor {plan.descriptor}, TSU {plan.tsu}")

    def check(self, until_asn):
        """Compare rx_on windows and TX frames of the slots before until_asn with the model."""
        node = self.node
        limit = rise_edge(node, self.begin(until_asn))
        rises = [r for r in self.edges.rises if r[0] < limit]
        falls = [f for f in self.edges.falls if f < limit + 4]
        expected = [e for e in self.rx_expected if e[0] < until_asn]
        # list every slot whose rx_on window differs before failing on the first
        got_by_edge = dict(rises)
        differ = [(hex(asn), channel, got_by_edge.get(rise)) for asn, rise, channel, _ in expected
                  if got_by_edge.get(rise) != channel]
        if differ:
            node.log.error("slots (ASN, model channel, channel seen) that differ: %s", differ[:12])
        for index, (asn, rise, channel, fall) in enumerate(expected):
            assert index < len(rises), f"ASN {asn:#x}: rx_on did not rise (expected at edge {rise})"
            assert rises[index] == (rise, channel), \
                f"ASN {asn:#x}: rx_on rose at edge {rises[index][0]} on channel {rises[index][1]}, " \
                f"expected edge {rise} on channel {channel}"
            assert index < len(falls) and falls[index] == fall, \
                f"ASN {asn:#x}: rx_on fell at edge {falls[index] if index < len(falls) else None}, expected {fall}"
        assert len(rises) == len(expected), \
            f"rx_on rose {len(rises)} times, the model expects {len(expected)}: extra at {rises[len(expected):][:3]}"
        attempts = [a for a in node.radio.attempts[self.first_attempt:] if a.rise_edge < limit]
        expected = [e for e in self.tx_expected if e[0] < until_asn]
        for index, (asn, edge, channel, source, data) in enumerate(expected):
            assert index < len(attempts), f"ASN {asn:#x}: no TX valid (expected at edge {edge} from {source})"
            attempt = attempts[index]
            assert (attempt.rise_edge, attempt.channel) == (edge, channel), \
                f"ASN {asn:#x}: TX valid rose at edge {attempt.rise_edge} on channel {attempt.channel}, " \
                f"expected edge {edge} on channel {channel}"
            got = bytes(attempt.frame.data) if attempt.frame is not None else None
            assert got == data, f"ASN {asn:#x}: frame {got.hex() if got else None} on air, expected " \
                f"{data.hex()} from {source}"
        assert len(attempts) == len(expected), \
            f"{len(attempts)} TX attempts, the model expects {len(expected)}"
        return len(rises), len(attempts)


def frame_bodies(rng, count=4):
    """Broadcast data frames without AR, each telling its descriptor by its DSN and length."""
    bodies = {}
    for d in range(count):
        bodies[d] = build_frame(DATA, dsn=0x40 + d, dst_pan=PAN, dst=0xFFFF, src=ADDR[0],
                                payload=bytes(rng.getrandbits(8) for _ in range(8 + 9 * d)))
    return bodies


async def queue_descriptor(node, queue, d, body, neighbor):
    await node.write(f"DESC{d}_QUEUE", queue_word(len(body), neighbor))
    assert queue.queue(d, len(body), neighbor)


# Cell choice and channels
async def cells_and_channels(dut, seed, hop_len, slots):
    env = await start_env(dut, seed=seed)
    node = env.nodes[0]
    tmpl = await configure(node)
    rng = random.Random(seed)
    hops = [rng.randrange(16) for _ in range(16)]
    await node.set_hopping(hops[:hop_len])
    options = ["tx", "rx", "tx rx", "tx shared", "tx rx shared", "tx sync", ""]
    size0 = rng.randrange(3, 8)
    size1 = rng.choice([s for s in range(4, 12) if s != size0])
    links0 = random_links(rng, size0, hop_len, options)
    links1 = random_links(rng, size1, hop_len, options)
    start_asn = (rng.randrange(1 << 8) << 32) | rng.getrandbits(32)
    index0 = start_index(links0, start_asn % size0)
    index1 = start_index(links1, start_asn % size1)
    dut._log.info("L %d, hopping %s, slotframe 0 size %d: %s", hop_len, hops[:hop_len], size0, links0)
    dut._log.info("slotframe 1 size %d: %s", size1, links1)
    await node.set_slotframe(0, size0, links0, index0)
    await node.set_slotframe(1, size1, links1, index1)
    frames = Slotframes.start(start_asn, {0: (size0, [l.word() for l in links0], index0),
                                          1: (size1, [l.word() for l in links1], index1)}, hops, hop_len)
    queue = TxQueue()
    bodies = frame_bodies(rng)
    for d, body in bodies.items():
        await node.write_frame(d, body)
        await queue_descriptor(node, queue, d, body, rng.choice(NEIGHBORS))

    async def host(runner, asn, plan):
        # requeue the frame sent in this slot to another neighbor, or leave it done
        if plan.kind == "tx" and plan.descriptor is not None and rng.random() < 0.8:
            d = plan.descriptor
            await node.write_raw(REGISTERS[f"DESC{d}_STATUS"].offset, FREE_COMMAND)
            assert queue.free(d)
            await queue_descriptor(node, queue, d, bodies[d], rng.choice(NEIGHBORS))
        elif rng.random() < 0.15:
            for d, desc in enumerate(queue.descriptors):
                if desc.state == DONE:
                    await node.write_raw(REGISTERS[f"DESC{d}_STATUS"].offset, FREE_COMMAND)
                    queue.free(d)
                    await queue_descriptor(node, queue, d, bodies[d], rng.choice(NEIGHBORS))
                    break

    start_time = (node.nt_of_fs(now_fs()) + 4000) & NT_MASK
    runner = SlotRunner(node, tmpl, frames, queue, start_asn, start_time, bodies)
    await node.start_schedule(start_asn, start_time)
    await runner.run(slots, host)
    await node.wait_nt(runner.begin(start_asn + slots), 100)
    rx_count, tx_count = runner.check(start_asn + slots)
    kinds = [plan.kind for _, plan in runner.plans]
    # the plan of the next slot is already made, so its descriptor is locked
    prefetch(frames.next_slot()[1], queue)
    dut._log.info("%d slots: %d TX, %d RX, %d idle matched the model", slots, tx_count, rx_count,
                  kinds.count("idle"))
    for d, desc in enumerate(queue.descriptors):
        status = await node.read(f"DESC{d}_STATUS")
        assert status & 3 == desc.state, f"DESC{d} state {status & 3}, model {desc.state}"
    status = await node.irq_status()
    assert not status >> 2 & 1 and status >> 10 & 1, f"IRQ_STATUS {status_irqs(status)}"
    assert await node.read("SF_ACTIVE") == 3
    env.check_clean()


@cocotb.test(**TIMEOUT)
async def test_cells_hop_len_1(dut):
    """Two slotframes, random links and frames, L = 1, every slot against the model."""
    await cells_and_channels(dut, 101, 1, 30)


@cocotb.test(**TIMEOUT)
async def test_cells_hop_len_3(dut):
    """Two slotframes, random links and frames, L = 3, every slot against the model."""
    await cells_and_channels(dut, 102, 3, 30)


@cocotb.test(**TIMEOUT)
async def test_cells_hop_len_16(dut):
    """Two slotframes, random links and frames, L = 16, every slot against the model."""
    await cells_and_channels(dut, 103, 16, 40)


# Start index and range errors
async def error_case(dut, node, tmpl, name, size0, links0, index0, hop_len, start_asn, slots=6):
    """Run slotframe 0 with these links beside a healthy slotframe 1 and check SCHED_ERROR's slot."""
    dut._log.info("case %s: size %d, start index %d, L %d, ASN %#x, links %s", name, size0, index0, hop_len,
                  start_asn, links0)
    await node.clear_irq()
    hops = list(range(3, 3 + hop_len))
    await node.set_hopping(hops)
    links1 = [Link(0, 0, rx=True, neighbor=2)]
    await node.set_slotframe(0, size0, links0, index0)
    await node.set_slotframe(1, 1, links1, 0)
    frames = Slotframes.start(start_asn, {0: (size0, [l.word() for l in links0], index0),
                                          1: (1, [l.word() for l in links1], 0)}, hops, hop_len)
    walker = frames.walkers[0]
    error_slot = start_asn if walker.error else None
    start_time = (node.nt_of_fs(now_fs()) + 4000) & NT_MASK
    runner = SlotRunner(node, tmpl, frames, TxQueue(), start_asn, start_time)
    await node.start_schedule(start_asn, start_time)
    for _ in range(slots):
        asn, plan = runner.plan_slot()
        if walker.error and error_slot is None:
            error_slot = asn
        # check the error bit at the start of the slot before the one whose walk failed
        begin = runner.begin(asn)
        await node.wait_nt(begin, 150)
        status = await node.irq_status()
        raised = bool(status >> 2 & 1)
        if error_slot is not None and error_slot <= asn:
            assert raised, f"{name}: SCHED_ERROR not raised by the start of ASN {asn:#x} ({walker.error})"
        elif error_slot is None:
            assert not raised, f"{name}: SCHED_ERROR raised by ASN {asn:#x} + 150 ticks with no error in the " \
                f"model, IRQ_STATUS {status_irqs(status)}, SF_ACTIVE {await node.read('SF_ACTIVE'):#b}"
        await node.wait_nt(begin, HOST_OFFSET)
    asn, _ = runner.plan_slot()
    await node.wait_nt(runner.begin(asn), 50)
    runner.check(asn)
    active = await node.read("SF_ACTIVE")
    expected = (0 if walker.error else 1) | 2
    assert active == expected, f"{name}: SF_ACTIVE {active:#b}, expected {expected:#b} ({walker.error})"
    if walker.error:
        dut._log.info("case %s: SCHED_ERROR from the walk of ASN %#x (%s), slotframe 1 ran on", name,
                      error_slot, walker.error)
    await stop_schedule(node, tmpl)


@cocotb.test(**TIMEOUT)
async def test_start_index_and_range_errors(dut):
    """Start in the middle of a list, a wrong START_INDEX, and each range error of a link."""
    env = await start_env(dut, seed=31)
    node = env.nodes[0]
    tmpl = await configure(node)
    base = 1_000_000
    links = [Link(0, 0, rx=True), Link(10, 1, rx=True), Link(40, 2, rx=True), Link(70, 0, rx=True)]
    size = 101
    asn = base + 51 - (base + 51) % size + 38     # counter 38, two slots before the link at 40
    cases = [
        ("middle of the list", size, links, 2, 3, asn),
        ("start index too low", size, links, 1, 3, asn),
        ("start index too high", size, links, 3, 3, asn),
        ("start index above the count", size, links, 5, 3, asn),
        ("offset at SIZE", 6, [Link(1, rx=True), Link(3, rx=True), Link(6, rx=True)], 0, 1, 6 * 1000),
        ("offset at SIZE, start index 1", 6, [Link(1, rx=True), Link(3, rx=True), Link(6, rx=True)], 1, 1,
         6 * 1000 + 2),
        ("offsets below SIZE, start index 0", 6, [Link(1, rx=True), Link(3, rx=True), Link(5, rx=True)], 0, 1,
         6 * 1000),
        ("channel offset at L = 1", 6, [Link(1, rx=True), Link(3, 1, rx=True)], 0, 1, 6 * 1000),
    ]
    for neighbor in range(8, 15):
        cases.append((f"neighbor index {neighbor}", 6, [Link(0, rx=True), Link(2, rx=True, neighbor=neighbor)],
                      0, 1, 6 * 1000))
    cases += [
        ("unsorted list", 8, [Link(1, rx=True), Link(4, rx=True), Link(2, rx=True)], 0, 1, 8 * 1000),
        ("third link on one offset", 8, [Link(1, rx=True), Link(3, rx=True), Link(3, tx=True),
                                         Link(3, rx=True)], 0, 1, 8 * 1000),
        ("two links on one offset", 8, [Link(1, rx=True), Link(3, tx=True), Link(3, rx=True)], 0, 1, 8 * 1000),
    ]
    only = os.environ.get("TSCH_CASES")
    failures = []
    for name, size0, links0, index0, hop_len, start_asn in cases:
        if only and not any(word in name for word in only.split(",")):
            continue
        try:
            await error_case(dut, node, tmpl, name, size0, links0, index0, hop_len, start_asn)
        except AssertionError as error:
            # go on with the other cases, and fail at the end
            dut._log.error("case %s failed: %s", name, error)
            failures.append(str(error).splitlines()[0])
            await stop_schedule(node, tmpl)
    assert not failures, "; ".join(failures)
    env.check_clean()


# SIZE 0 at the start
@cocotb.test(**TIMEOUT)
async def test_size_zero_at_start(dut):
    """SF1_SIZE 0 with SF1_CTRL.ENABLE set beside a valid slotframe 0: SCHED_ERROR, and slotframe 0 runs alone."""
    env = await start_env(dut, seed=37)
    node = env.nodes[0]
    tmpl = await configure(node)
    hops = [3, 7, 11]
    await node.set_hopping(hops)
    size0, start_asn = 4, 0x2345
    links0 = [Link(0, 1, rx=True), Link(2, 0, rx=True)]
    links1 = [Link(0, 2, rx=True, neighbor=2)]
    index0 = start_index(links0, start_asn % size0)
    await node.set_slotframe(0, size0, links0, index0)
    await node.set_slotframe(1, 0, links1, 0)
    frames = Slotframes.start(start_asn, {0: (size0, [link.word() for link in links0], index0),
                                          1: (0, [link.word() for link in links1], 0)}, hops, len(hops))
    assert frames.walkers[0].error is None and frames.walkers[1].error == "SIZE 0"
    await node.clear_irq()
    start_time = (node.nt_of_fs(now_fs()) + 4000) & NT_MASK
    runner = SlotRunner(node, tmpl, frames, TxQueue(), start_asn, start_time)
    await node.start_schedule(start_asn, start_time)

    # the setup ends with the error within 512 cycles of the start command
    await node.wait_edge(node.access_edge + 1 + 512)
    status = await node.irq_status()
    active = await node.read("SF_ACTIVE")
    dut._log.info("512 cycles after the start command: IRQ_STATUS %s, SF_ACTIVE %s", status_irqs(status),
                  bin(active))
    assert status == irq_mask("SCHED_ERROR"), f"IRQ_STATUS {status_irqs(status)} after the setup"
    assert active == 0b01, f"SF_ACTIVE {active:#b} after the setup, expected 0b01"

    # slotframe 0 runs on alone
    slots = 8
    await runner.run(slots)
    asn, _ = runner.plan_slot()
    await node.wait_nt(runner.begin(asn), 50)
    rx_windows, _ = runner.check(asn)
    status = await node.irq_status()
    active = await node.read("SF_ACTIVE")
    enable = await node.read("SF1_CTRL")
    dut._log.info("%d slots: %d rx_on windows as the model, IRQ_STATUS %s, SF_ACTIVE %s, SF1_CTRL %#x",
                  slots, rx_windows, status_irqs(status), bin(active), enable)
    assert status == irq_mask("SCHED_ERROR", "STARTED"), f"IRQ_STATUS {status_irqs(status)} after {slots} slots"
    assert active == 0b01, f"SF_ACTIVE {active:#b} after {slots} slots, expected 0b01"
    assert enable == 1, f"SF1_CTRL reads {enable:#x}, SCHED_ERROR must leave ENABLE set"
    await stop_schedule(node, tmpl)
    env.check_clean()


# Schedule changes while running
@cocotb.test(**TIMEOUT)
async def test_changes_while_running(dut):
    """Enable slotframe 1, resize slotframe 0 and change L while running, against a node started with them."""
    env = await start_env(dut, seed=41, nodes=2)
    a, b = env.nodes
    tmpl = await configure(a)
    await configure(b)
    hops = [2, 7, 11, 4, 9, 13, 0, 5]
    # keep every offset below the old and the new size
    links0 = [Link(0, 0, rx=True), Link(2, 1, rx=True), Link(3, 2, rx=True), Link(4, 1, rx=True)]
    links1 = [Link(1, 0, rx=True), Link(4, 2, rx=True)]
    old_size0, new_size0, size1, old_len, new_len = 5, 7, 6, 3, 5
    start_asn = 0x2_0000_0000 + 12345
    for node in env.nodes:
        await node.write("HOP_LIST_LO", hop_words(hops)[0])
    await a.write("HOP_LEN", old_len)
    await b.write("HOP_LEN", new_len)
    await a.set_slotframe(0, old_size0, links0, start_index(links0, start_asn % old_size0))
    await a.set_slotframe(1, size1, links1, 0, enable=False)
    await b.set_slotframe(0, new_size0, links0, start_index(links0, start_asn % new_size0))
    await b.set_slotframe(1, size1, links1, start_index(links1, start_asn % size1))
    model_a = Slotframes.start(start_asn, {0: (old_size0, [l.word() for l in links0],
                                               start_index(links0, start_asn % old_size0))}, hops, old_len)
    model_b = Slotframes.start(start_asn, {0: (new_size0, [l.word() for l in links0],
                                               start_index(links0, start_asn % new_size0)),
                                           1: (size1, [l.word() for l in links1],
                                               start_index(links1, start_asn % size1))}, hops, new_len)
    start_time = (a.nt_of_fs(now_fs()) + 6000) & NT_MASK
    runner_a = SlotRunner(a, tmpl, model_a, TxQueue(), start_asn, start_time)
    runner_b = SlotRunner(b, tmpl, model_b, TxQueue(), start_asn, start_time)
    for node in env.nodes:
        await node.start_schedule(start_asn, start_time)
    changes = {}

    def apply_changes(asn):
        # model of node A: the change takes effect at the slot it names
        change = changes.pop(asn, None)
        if change == "enable":
            walker = Walker(size1, [l.word() for l in links1], start_index(links1, asn % size1), model_a.hop_len)
            walker.start(asn)
            model_a.walkers[1] = walker
        elif change == "resize":
            walker = Walker(new_size0, [l.word() for l in links0], start_index(links0, asn % new_size0),
                            model_a.hop_len)
            walker.start(asn)
            model_a.walkers[0] = walker
        elif change == "hop_len":
            model_a.hop_len = new_len
            for walker in model_a.walkers.values():
                walker.hop_len = new_len

    async def write_change(asn, kind):
        if kind == "enable":
            await a.write("SF1_LINKS", links_word(len(links1), 0, start_index(links1, (asn + 2) % size1)))
            await a.write("SF1_CTRL", 1)
        elif kind == "resize":
            await a.write("SF0_LINKS", links_word(len(links0), 0, start_index(links0, (asn + 2) % new_size0)))
            await a.write("SF0_SIZE", new_size0)
        else:
            await a.write("HOP_LEN", new_len)
        assert a.edge_at(now_fs()) < rise_edge(a, runner_a.begin(asn + 1)) - 10
        changes[asn + 2] = kind
        dut._log.info("%s written in ASN %#x, takes effect at ASN %#x", kind, asn, asn + 2)

    plan_at = {start_asn + 3: "enable", start_asn + 9: "resize", start_asn + 16: "hop_len"}
    last = start_asn + 26
    for asn in range(start_asn, last):
        apply_changes(asn)
        runner_a.plan_slot()
        runner_b.plan_slot()
        await a.wait_nt(runner_a.begin(asn), 4000)
        if asn in plan_at:
            await write_change(asn, plan_at[asn])
    await a.wait_nt(runner_a.begin(last), 100)
    for node in env.nodes:
        status = await node.irq_status()
        dut._log.info("node %d: IRQ_STATUS %s, SF_ACTIVE %s", node.index, status_irqs(status),
                      bin(await node.read("SF_ACTIVE")))
    runner_a.check(last)
    runner_b.check(last)
    tail_a = [(asn, ch) for asn, _, ch, _ in runner_a.rx_expected if asn >= start_asn + 18]
    tail_b = [(asn, ch) for asn, _, ch, _ in runner_b.rx_expected if asn >= start_asn + 18]
    assert tail_a == tail_b, "the model gives node A other cells than node B after the last change"
    dut._log.info("node A's cells and channels match node B's from ASN %#x", start_asn + 18)
    for node in env.nodes:
        status = await node.irq_status()
        assert not status >> 2 & 1, f"node {node.index}: SCHED_ERROR"
        assert await node.read("SF_ACTIVE") == 3
    env.check_clean()


@cocotb.test(**TIMEOUT)
async def test_bank_swap_and_active_write(dut):
    """A bank swap takes effect at the wrap after the request, and an active-bank write at the next walk."""
    env = await start_env(dut, seed=42)
    node = env.nodes[0]
    tmpl = await configure(node)
    hops = [1, 6, 12]
    await node.set_hopping(hops)
    size = 4
    bank0 = [Link(0, 0, rx=True), Link(1, 1, rx=True), Link(3, 2, rx=True)]
    bank1 = [Link(1, 2, rx=True), Link(2, 0, rx=True), Link(2, 1, tx=True)]
    start_asn = 4000
    await node.set_slotframe(0, size, bank0, 0)
    await node.write_links(0, 1, bank1)
    frames = Slotframes.start(start_asn, {0: (size, [l.word() for l in bank0], 0)}, hops, 3)
    walker = frames.walkers[0]
    start_time = (node.nt_of_fs(now_fs()) + 4000) & NT_MASK
    runner = SlotRunner(node, tmpl, frames, TxQueue(), start_asn, start_time)
    await node.start_schedule(start_asn, start_time)
    swap_slot = None
    for asn in range(start_asn, start_asn + 20):
        # bank change in the model for the walk of a slot with counter 0
        if swap_slot is not None and asn >= swap_slot and asn % size == 0 and walker.links != [
                l.word() for l in bank1]:
            walker.links, walker.pointer = [l.word() for l in bank1], 0
            swap_at = asn
        runner.plan_slot()
        begin = runner.begin(asn)
        await node.wait_nt(begin, 4000)
        if asn == start_asn + 5:
            # request the swap after the walk of asn + 1 began
            await node.write("SF0_LINKS", links_word(len(bank0), len(bank1), 0))
            await node.write_raw(REGISTERS["SF0_CTRL"].offset, 0x3)
            assert await node.read("SWAP_PENDING") == 1
            swap_slot = asn + 2
            dut._log.info("SWAP requested in ASN %#x", asn)
        if asn == start_asn + 15:
            # active-bank write after this slot's walk, used by the walk of asn + 2
            await node.wait_nt(begin, tmpl.slot_ticks - tmpl.us_ticks * tmpl.prefetch + 40)
            new = Link(3, 1, rx=True)
            await node.ram_write(128 + 32 * 1 + 2, new.word())
            assert node.edge_at(now_fs()) < rise_edge(node, runner.begin(asn + 1)) + 150
            dut._log.info("active bank link 2 rewritten in ASN %#x", asn)
            pending_write = (asn + 2, new.word())
        if asn == start_asn + 16:
            target, word = pending_write
            walker.links[2] = word
    assert await node.read("SWAP_PENDING") == 0 and await node.read("BANK") == 1
    await node.wait_nt(runner.begin(start_asn + 20), 50)
    runner.check(start_asn + 20)
    dut._log.info("swap took effect at ASN %#x, counter 0", swap_at)
    assert not (await node.irq_status()) >> 2 & 1
    env.check_clean()


async def walk_error_with_resize(dut, seed, disable):
    """A resize written together with links that fail the walk of the next slot must not restart the slotframe.

    In slot A the host writes links 2 to 7 into the active bank, the link
    count 8 with START_INDEX for slot A + 2, and SIZE 8. The walk for slot
    A + 1 still uses SIZE 2 and stops the slotframe on link 2. It must stay
    stopped until the SF0_CTRL write with ENABLE 1 in slot B, and then run
    at SIZE 8 from slot B + 2. With disable set, ENABLE 0 is written after
    the error.
    """
    env = await start_env(dut, seed=seed)
    node = env.nodes[0]
    tmpl = await configure(node)
    hops = [3, 9, 14, 1, 6, 11, 0, 12]
    await node.set_hopping(hops)
    links = [Link(k, 3 * k % 8, rx=True) for k in range(8)]
    words = [link.word() for link in links]
    start_asn = 0x3_0000_1000
    await node.set_slotframe(0, 2, links[:2], start_index(links[:2], start_asn % 2))
    frames = Slotframes.start(start_asn, {0: (2, words[:2], start_index(links[:2], start_asn % 2))}, hops, 8)
    start_time = (node.nt_of_fs(now_fs()) + 4000) & NT_MASK
    runner = SlotRunner(node, tmpl, frames, TxQueue(), start_asn, start_time)
    await node.start_schedule(start_asn, start_time)
    slot_a, slot_b = start_asn + 4, start_asn + 9
    last = slot_b + 8
    soft = Soft(dut._log)
    for asn in range(start_asn, last):
        if asn == slot_b + 2:
            walker = Walker(8, words, start_index(links, asn % 8), 8)
            walker.start(asn)
            frames.walkers[0] = walker
        runner.plan_slot()
        begin = runner.begin(asn)
        if asn == slot_a:
            # write ahead of the walk for A + 1, which begins 192 cycles into slot A
            await node.wait_nt(begin, 4)
            walk_edge = first_cycle_reached(node, begin) + 192
            for index in range(2, 8):
                await node.ram_write(128 + index, words[index])
            await node.write("SF0_LINKS", links_word(8, 0, start_index(links, (asn + 2) % 8)))
            await node.write("SF0_SIZE", 8)
            assert node.last_edge() < walk_edge - 8, \
                f"writes of slot A ended at edge {node.last_edge()}, too close to the walk at {walk_edge}"
            frames.walkers[0].links = list(words)
            dut._log.info("ASN %#x: links 2 to 7, count 8 and SIZE 8 written", asn)
        await node.wait_nt(begin, HOST_OFFSET)

        # SF_ACTIVE once the walk for the next slot has begun
        active = await node.read("SF_ACTIVE")
        expected = int(asn < slot_a or asn > slot_b)
        soft.expect(active == expected, f"ASN A{asn - slot_a:+d}: SF_ACTIVE {active}, expected {expected}")
        if asn == slot_a:
            status = await node.irq_status()
            assert status >> 2 & 1, f"no SCHED_ERROR from the walk for A + 1, IRQ_STATUS {status_irqs(status)}"
            await node.clear_irq()
            if disable:
                await node.write("SF0_CTRL", 0)
                dut._log.info("ASN %#x: SF0_CTRL written with ENABLE 0 after the error", asn)
        enable = await node.read("SF0_CTRL") & 1
        expected = int(not disable or asn < slot_a or asn > slot_b)
        soft.expect(enable == expected, f"ASN A{asn - slot_a:+d}: SF0_CTRL.ENABLE {enable}, expected {expected}")
        if asn == slot_b:
            await node.write("SF0_LINKS", links_word(8, 0, start_index(links, (asn + 2) % 8)))
            await node.write("SF0_CTRL", 1)
            dut._log.info("ASN %#x: SF0_CTRL written with ENABLE 1, slotframe 0 restarts at %#x", asn, asn + 2)
    await node.wait_nt(runner.begin(last), 50)
    kinds = [(asn - slot_a, plan.kind) for asn, plan in runner.plans]
    dut._log.info("model cells from slot A: %s", [f"A{k:+d} {kind}" for k, kind in kinds if k >= -1])

    # no cell of slotframe 0 while it is stopped
    stopped = [asn for asn in range(slot_a + 1, slot_b + 2)
               if any(rise_edge(node, runner.begin(asn)) <= edge < rise_edge(node, runner.begin(asn + 1))
                      for edge, _ in runner.edges.rises)]
    soft.expect(not stopped, f"rx_on rose in slots {[f'A{asn - slot_a:+d}' for asn in stopped]}, while "
                f"slotframe 0 is stopped from A+1 to B+1 = A{slot_b + 1 - slot_a:+d}")
    try:
        runner.check(last)
    except AssertionError as error:
        soft.expect(False, f"cells against the model: {error}")
    status = await node.irq_status()
    soft.expect(not status >> 2 & 1, f"SCHED_ERROR raised again after slot A, IRQ_STATUS {status_irqs(status)}")
    soft.check()
    env.check_clean()


@cocotb.test(**TIMEOUT)
async def test_walk_error_drops_resize(dut):
    """A walk error drops a resize pending for its slotframe, which stays stopped until enabled again."""
    await walk_error_with_resize(dut, 43, disable=False)


@cocotb.test(**TIMEOUT)
async def test_walk_error_drops_resize_disabled(dut):
    """The same with ENABLE 0 written after the error, which changes nothing until ENABLE 1."""
    await walk_error_with_resize(dut, 44, disable=True)


# Walk error and a schedule change in neighboring cycles
ERROR_HOPS = [3, 8, 12, 1, 14]
ERROR_LINKS0 = [Link(k, (3 * k + 1) % 5, rx=True) for k in range(8)]
ERROR_LINKS1 = [Link(0, 2, rx=True)]
# link 4 with offset 3 is below the counter 4 of slot A + 1 and passes the start check at counter 5
ERROR_BAD = Link(3, 0, rx=True)
ERROR_ASN = 0x5_0000_0101
# outcomes by the cycle of the write against the error cycle: an SF0_CTRL write is an enable only when
# SF_ACTIVE reads 0 in its access phase, the cycle before it reaches the scheduler
ERROR_OUTCOMES = {
    "SF0_CTRL": {-1: "stopped", 0: "stopped", 1: "stopped", 2: "restarted"},
    "SF0_SIZE": {-1: "stopped", 0: "stopped", 1: "stopped", 2: "stopped"},
}


async def walk_error_meets_write(dut, node, tmpl, strobes, register, delta, error_offset):
    """Break link 4 in slot A and land a write of register delta cycles from the walk's error.

    register None is the reference run, which finds the error's offset from
    the start of slot A. Returns the problems, that offset and the outcome.
    """
    words = [link.word() for link in ERROR_LINKS0]
    start_asn = ERROR_ASN
    slot_a = start_asn + 2
    slot_b = slot_a + 3
    last = slot_b + 8
    index1 = start_index(ERROR_LINKS1, start_asn % 3)
    await node.write("SF0_LINKS", links_word(8, 8, start_asn % 8))
    await node.write("SF1_LINKS", links_word(1, 0, index1))
    await node.clear_irq()
    first_bank = await node.read("BANK") & 1
    frames = Slotframes.start(start_asn, {0: (8, words, start_asn % 8), 1: (3, [ERROR_LINKS1[0].word()], index1)},
                              ERROR_HOPS, len(ERROR_HOPS))
    start_time = (node.nt_of_fs(now_fs()) + 4000) & NT_MASK
    runner = SlotRunner(node, tmpl, frames, TxQueue(), start_asn, start_time)
    await node.start_schedule(start_asn, start_time)
    settled = ERROR_OUTCOMES[register][delta] if register else "stopped"
    restart = {"stopped": slot_b + 2, "restarted": slot_a + 2, None: None}[settled]
    outcome = settled
    problems = []
    for asn in range(start_asn, last):
        if asn == restart:
            walker = Walker(8, list(words), asn % 8, len(ERROR_HOPS))
            walker.start(asn)
            frames.walkers[0] = walker
        runner.plan_slot()
        begin = runner.begin(asn)
        if asn == slot_a:
            # break link 4 of both banks before the walk for A + 1, and land the write by the error cycle
            await node.wait_nt(begin, 4)
            slot_edge = first_cycle_reached(node, begin)
            rises = len(strobes.irq_rises)
            for other in range(2):
                await node.ram_write(128 + 32 * other + 4, ERROR_BAD.word())
            await node.write("SF0_LINKS", links_word(8, 8, (slot_a + 2) % 8))
            frames.walkers[0].links[4] = ERROR_BAD.word()
            if register:
                landing = slot_edge + error_offset + delta
                value = 0x3 if register == "SF0_CTRL" else 8
                await node.write_in_cycle(landing - 1, REGISTERS[register].offset, value)
                dut._log.info("  %s written with %#x, reaching the scheduler in cycle S + %d", register, value,
                              landing - slot_edge)
        await node.wait_nt(begin, HOST_OFFSET)
        active = await node.read("SF_ACTIVE")

        if asn == slot_a:
            irq = await node.irq_status()
            seen = [edge - 1 - slot_edge for edge in strobes.irq_rises[rises:]]
            dut._log.info("  SCHED_ERROR raised in cycle S + %s of slot A", seen)
            if not irq & irq_mask("SCHED_ERROR") or len(seen) != 1:
                problems.append(f"slot A: IRQ_STATUS {status_irqs(irq)}, error cycles S + {seen}, expected one "
                                "SCHED_ERROR")
            elif error_offset is None:
                error_offset = seen[0]
            elif seen[0] != error_offset:
                problems.append(f"error in cycle S + {seen[0]}, the reference run had S + {error_offset}")
            await node.clear_irq()
        if asn == slot_a + 1:
            if outcome is None:
                outcome = "restarted" if active & 1 else "stopped"
                restart = slot_a + 2 if active & 1 else slot_b + 2
            for other in range(2):
                await node.ram_write(128 + 32 * other + 4, words[4])
            dut._log.info("  after the error: BANK %d, SWAP_PENDING %d", await node.read("BANK") & 1,
                          await node.read("SWAP_PENDING") & 1)
        # slot A reads 0 under either outcome
        expected = int(asn < slot_a or asn + 1 >= (restart or slot_a + 2)) | 2
        if active != expected:
            problems.append(f"ASN A{asn - slot_a:+d}: SF_ACTIVE {active:#b}, expected {expected:#b} for "
                            f"slotframe 0 {outcome}")
        if asn == slot_b:
            await node.write("SF0_LINKS", links_word(8, 8, (slot_b + 2) % 8))
            await node.write_raw(REGISTERS["SF0_CTRL"].offset, 1)

    await node.wait_nt(runner.begin(last), 50)
    try:
        runner.check(last)
    except AssertionError as error:
        problems.append(f"cells against the model with slotframe 0 back at A{restart - slot_a:+d}: {error}")
    irq = await node.irq_status()
    if irq:
        problems.append(f"IRQ_STATUS {status_irqs(irq)} after slot A, expected nothing")

    # the swap is taken at once or at the counter 0 of slot B + 2, but taken once
    swaps = int(register == "SF0_CTRL")
    banks = (await node.read("BANK") & 1, await node.read("SWAP_PENDING") & 1)
    dut._log.info("  model: slotframe 0 %s, back at A%+d; BANK %d, SWAP_PENDING %d", outcome, restart - slot_a,
                  *banks)
    if banks != (first_bank ^ swaps, 0):
        problems.append(f"BANK {banks[0]} and SWAP_PENDING {banks[1]} at the end, expected BANK "
                        f"{first_bank ^ swaps} after {swaps} swap requests")
    await stop_schedule(node, tmpl)
    return problems, error_offset, outcome


async def walk_error_meets_write_cases(dut, seed, register):
    env = await start_env(dut, seed=seed)
    node = env.nodes[0]
    tmpl = await configure(node)
    await node.write("IRQ_ENABLE", irq_mask("SCHED_ERROR"))
    await node.set_hopping(ERROR_HOPS)
    # both banks alike, so a swap taken at any time changes no cell
    await node.write_links(0, 1, ERROR_LINKS0)
    await node.set_slotframe(0, 8, ERROR_LINKS0)
    await node.set_slotframe(1, 3, ERROR_LINKS1)
    strobes = StrobeLog(node)
    dut._log.info("reference run without a write")
    problems, error_offset, _ = await walk_error_meets_write(dut, node, tmpl, strobes, None, 0, None)
    assert not problems, "; ".join(problems)
    assert error_offset >= 192, f"SCHED_ERROR in cycle S + {error_offset}, before the first link read in S + 192"
    failures = []
    for delta in (-1, 0, 1, 2):
        name = f"{register} write at error cycle {delta:+d}"
        dut._log.info("case %s", name)
        problems, _, outcome = await walk_error_meets_write(dut, node, tmpl, strobes, register, delta,
                                                            error_offset)
        for problem in problems:
            dut._log.error("case %s: %s", name, problem)
            failures.append(f"{name}: {problem}")
        if not problems:
            dut._log.info("case %s passed, slotframe 0 %s", name, outcome)
    env.check_clean()
    assert not failures, "; ".join(failures)


@cocotb.test(**TIMEOUT)
async def test_walk_error_meets_ctrl_write(dut):
    """SF0_CTRL written with ENABLE and SWAP in the cycle before, of and after a walk error."""
    await walk_error_meets_write_cases(dut, 45, "SF0_CTRL")


@cocotb.test(**TIMEOUT)
async def test_walk_error_meets_size_write(dut):
    """SF0_SIZE written in the cycle before, of and after a walk error."""
    await walk_error_meets_write_cases(dut, 46, "SF0_SIZE")


# Start and time
@cocotb.test(**TIMEOUT)
async def test_steps_and_late_slots(dut):
    """Step while pending, step while running, a slot whose successor began, and START_LEAD bounds."""
    env = await start_env(dut, seed=51)
    node = env.nodes[0]
    tmpl = await configure(node)
    await node.set_hopping([4])
    await node.set_slotframe(0, 1, [Link(0, 0, rx=True)])
    log = EdgeLog(node)
    soft = Soft(dut._log)

    dut._log.info("step while the start is pending")
    start_time = (node.nt_of_fs(now_fs()) + 5000) & NT_MASK
    await node.start_schedule(77, start_time)
    assert await node.read("STATUS") & 3 == 2
    node.step(3000)
    await node.cycles(6)
    status = await node.irq_status()
    assert status == irq_mask("TIME_LOST"), f"IRQ_STATUS {status_irqs(status)} after a step while pending"
    assert await node.read("CTRL") & 1 == 0 and await node.read("STATUS") & 3 == 0
    await node.wait_nt(start_time, tmpl.slot_ticks)
    assert not log.rises and await node.irq_status() == irq_mask("TIME_LOST"), "schedule started after TIME_LOST"
    await node.clear_irq()
    node.values["CTRL"] &= ~1

    dut._log.info("step while running, inside an RX window")
    start_time = (node.nt_of_fs(now_fs()) + 4000) & NT_MASK
    await node.start_schedule(100, start_time)
    begin = tmpl.slot_start(start_time, 100, 101)
    await node.wait_nt(begin, tmpl.us_ticks * tmpl.rx_offset + 500)
    assert node.radio.rx_on, "rx_on low inside the RX window"
    step_edge = node.last_edge() + 1
    node.step(-777)
    await node.cycles(8)
    falls = [edge for edge in log.falls if edge >= step_edge]
    assert falls and falls[0] <= step_edge + 3, f"rx_on fell at {falls[:1]}, the step was at edge {step_edge + 1}"
    status = await node.irq_status()
    soft.expect(status == irq_mask("STARTED", "TIME_LOST", "SLOT_CUT"),
                f"IRQ_STATUS {status_irqs(status)} after a step in an RX window, "
                "expected STARTED, TIME_LOST and SLOT_CUT")
    assert await node.read("CTRL") & 1 == 0 and await node.read("STATUS") & 3 == 0
    rises = len(log.rises)
    await node.cycles(tmpl.slot_ticks * 2)
    assert len(log.rises) == rises, "rx_on rose after TIME_LOST"
    await node.clear_irq()
    node.values["CTRL"] &= ~1

    dut._log.info("START_TIME at START_LEAD - 1 and START_LEAD ahead")
    await start_at_lead(node, START_LEAD - 1)
    await node.cycles(4)
    status = await node.irq_status()
    assert status == irq_mask("START_LATE"), f"IRQ_STATUS {status_irqs(status)}"
    await node.clear_irq()
    node.values["CTRL"] &= ~1
    start_time = await start_at_lead(node, START_LEAD)
    await node.wait_nt(start_time, 40)
    status = await node.irq_status()
    assert status == irq_mask("STARTED"), f"IRQ_STATUS {status_irqs(status)} at START_LEAD"
    await stop_schedule(node, tmpl)
    await node.clear_irq()

    dut._log.info("slots of 2 ticks, so each slot's successor has begun when it starts")
    await node.write("TS_LENGTH", 2)
    await node.write("PREFETCH", 1)
    start_time = (node.nt_of_fs(now_fs()) + 4000) & NT_MASK
    rises = len(log.rises)
    await node.start_schedule(5, start_time)
    await node.wait_nt(start_time, 40)
    status = await node.irq_status()
    assert status >> 5 & 1, f"IRQ_STATUS {status_irqs(status)}, expected TIME_LOST"
    assert await node.read("CTRL") & 1 == 0 and await node.read("STATUS") & 3 == 0
    assert len(log.rises) == rises
    env.check_clean()
    soft.check()


# Start commands at the end of a schedule
class StrobeLog:
    """Cycles in which tsu_tsch_step is high and cycles in which tsch_host_irq rises."""

    def __init__(self, node):
        self.steps, self.irq_rises = [], []
        self.previous_irq = 0
        node.on_edge.append(self)

    def __call__(self, node, edge):
        if int(node.h["tsu_tsch_step"].value):
            self.steps.append(edge)
        if node.irq_value and not self.previous_irq:
            self.irq_rises.append(edge)
        self.previous_irq = node.irq_value


START_IRQS = irq_mask("START_LATE", "RUN_REFUSED")
ENDING_IRQS = {
    "time loss": irq_mask("STARTED", "TIME_LOST"),
    "stop at the slot end": irq_mask("STARTED"),
    "step while pending": irq_mask("TIME_LOST"),
    "stop while pending": 0,
}


async def start_after_end(dut, node, tmpl, strobes, rx_log, ending, offset, expect):
    """End a schedule, then give a start command that lands offset cycles after the cycle that ends it.

    The ending cycle is the step strobe's cycle for a step, the first cycle in
    which the slot end is reached for a stop at the slot end, and the cycle in
    which the stop command lands for a stop while pending. expect is "late",
    "refused", "none" (no start command) or "start".
    """
    ctrl = REGISTERS["CTRL"].offset
    await node.clear_irq()
    start_asn = 0x1234
    pending = ending.endswith("pending")
    start_time = (node.nt_of_fs(now_fs()) + (3000 if pending else 4000)) & NT_MASK
    await node.start_schedule(start_asn, start_time)
    if ending == "step while pending":
        await node.cycles(1000)
    elif ending == "stop while pending":
        # START_TIME is then 800 ticks ahead, before the first prefetch and below START_LEAD
        await node.wait_nt(start_time, -800)
    else:
        await node.wait_nt(start_time, 5000)
    state = await node.read("STATUS") & 3
    assert state == (2 if pending else 1), f"STATUS {state:#b} before the {ending}, expected " \
        f"{'PENDING' if pending else 'RUNNING'}"

    # end the schedule
    if ending in ("time loss", "step while pending"):
        end = node.last_edge() + 12
        delta = -20000 if expect == "start" else {"time loss": 500, "step while pending": 5000}[ending]
        cocotb.start_soon(node.step_in_cycle(end, delta))
    elif ending == "stop at the slot end":
        await node.write("RUN", 0)
        end = first_cycle_reached(node, tmpl.slot_start(start_time, start_asn, start_asn + 1))
    else:
        end = node.last_edge() + 12
        await node.write_in_cycle(end - 1, ctrl, 0)
    landing = end + offset
    rises_before, rx_before = len(strobes.irq_rises), len(rx_log.rises)
    await node.write_in_cycle(landing - 1, ctrl, 1)
    await node.wait_edge(landing + 2)
    dut._log.info("  %s in cycle %d, start command in cycle %d with START_TIME %d ticks ahead", ending, end,
                  landing, signed48(start_time - node.nt_in_cycle(landing)))
    if ending in ("time loss", "step while pending"):
        assert end in strobes.steps, f"step strobe in cycles {strobes.steps[-3:]}, not in {end}"

    # check the start command
    problems = []
    irq = await node.irq_status()
    state = await node.read("STATUS") & 3
    run = await node.read("CTRL") & 1
    rises = [edge - landing for edge in strobes.irq_rises[rises_before:]]
    seen = f"IRQ_STATUS {status_irqs(irq)}, STATUS {state:#b}, CTRL.RUN {run}, START_LATE or RUN_REFUSED " \
        f"interrupt at landing {['%+d' % r for r in rises]}"
    dut._log.info("  %s", seen)
    if expect == "start":
        if (irq & START_IRQS, state, run) != (0, 2, 1):
            problems.append(f"expected PENDING with CTRL.RUN 1, {seen}")
    else:
        allowed = {"late": [irq_mask("START_LATE")], "refused": [irq_mask("RUN_REFUSED")], "none": [0]}[expect]
        events = [ENDING_IRQS[ending] | mask for mask in allowed]
        if irq not in events or state != 0 or run != 0 or rises != ([] if expect == "none" else [1]):
            names = " or ".join(",".join(status_irqs(e)) or "none" for e in events)
            problems.append(f"expected {names} with the interrupt from landing +1, STATUS 0 and CTRL.RUN 0, "
                            f"{seen}")

    if expect == "start":
        # the start is pending and runs from START_TIME
        await node.wait_nt(start_time, 40)
        state = await node.read("STATUS") & 3
        irq = await node.irq_status()
        if state != 1 or not irq & irq_mask("STARTED"):
            problems.append(f"STATUS {state:#b} and IRQ_STATUS {status_irqs(irq)} at START_TIME, expected "
                            "RUNNING and STARTED")
        await node.wait_nt(tmpl.rx_close(start_time), 10)
        rx = rx_log.rises[rx_before:]
        open_edge = rise_edge(node, tmpl.rx_open(start_time))
        if [edge for edge, _ in rx] != [open_edge]:
            problems.append(f"rx_on rose at {[edge for edge, _ in rx]}, expected {open_edge} in the first slot")
        await stop_schedule(node, tmpl)
    else:
        # nothing starts later
        await node.clear_irq()
        await node.cycles(2000)
        irq = await node.irq_status()
        state = await node.read("STATUS") & 3
        if irq or state or rx_log.rises[rx_before:]:
            problems.append(f"within 2,000 cycles after it: IRQ_STATUS {status_irqs(irq)}, STATUS {state:#b}, "
                            f"rx_on rose at {[edge for edge, _ in rx_log.rises[rx_before:]]}")
        if state:
            await stop_schedule(node, tmpl)
    node.values["CTRL"] &= ~1
    await node.write("CTRL", node.values["CTRL"])
    return problems


async def start_after_end_cases(dut, seed, cases):
    """Run start_after_end for each (ending, offset, expect) and fail at the end on any mismatch."""
    env = await start_env(dut, seed=seed, ppm=[0])
    node = env.nodes[0]
    tmpl = await configure(node)
    await node.set_hopping([6])
    await node.set_slotframe(0, 1, [Link(0, 0, rx=True)])
    await node.write("IRQ_ENABLE", START_IRQS)
    strobes = StrobeLog(node)
    rx_log = EdgeLog(node)
    only = os.environ.get("TSCH_CASES")
    failures = []
    for ending, offset, expect in cases:
        name = f"{ending}, command at {offset:+d}, {expect}"
        if only and not any(word in name for word in only.split(",")):
            continue
        dut._log.info("case %s", name)
        problems = await start_after_end(dut, node, tmpl, strobes, rx_log, ending, offset, expect)
        for problem in problems:
            dut._log.error("case %s: %s", name, problem)
            failures.append(f"{name}: {problem}")
        if not problems:
            dut._log.info("case %s passed", name)
    dut._log.info("%d cases failed", len({f.split(':')[0] for f in failures}))
    env.check_clean()
    assert not failures, "; ".join(failures)


@cocotb.test(**TIMEOUT)
async def test_start_after_time_loss(dut):
    """A start command in each cycle after a step stops a running schedule, late and in time."""
    await start_after_end_cases(dut, 52, [
        ("time loss", 1, "none"), ("time loss", 2, "late"), ("time loss", 3, "late"), ("time loss", 4, "late"),
        ("time loss", 2, "start")])


@cocotb.test(**TIMEOUT)
async def test_start_after_stop_or_cancel(dut):
    """A start command in each cycle around a cancelled start and around a stop at a slot end."""
    await start_after_end_cases(dut, 53, [
        ("step while pending", 1, "none"), ("step while pending", 2, "late"),
        ("step while pending", 3, "late"), ("step while pending", 4, "late"),
        ("stop while pending", 2, "late"), ("stop while pending", 3, "late"),
        ("stop while pending", 4, "late"),
        # STATUS.RUNNING falls with the slot clock after the cycle in which the slot
        # end is first reached, so a command written up to that cycle is refused
        ("stop at the slot end", -1, "refused"), ("stop at the slot end", 0, "refused"),
        ("stop at the slot end", 1, "refused"), ("stop at the slot end", 2, "late"),
        ("stop at the slot end", 3, "late")])


# Restart after a cancelled setup
async def read_in_cycle(node, cycle, offset):
    """Read with its access phase in the cycle that ends at edge cycle."""
    if node.last_edge() > cycle - 2:
        raise AssertionError(f"node {node.index}: cycle {cycle} too close for a read")
    await node.wait_edge(cycle - 2)
    value, error, waits = await node.access(offset, now=True)
    if error or waits or node.access_edge != cycle:
        raise AssertionError(f"node {node.index}: read of {offset:#x} ended at edge {node.access_edge} "
                             f"with {waits} waits, PSLVERR {error}, not in cycle {cycle}")
    return value


RESTART_HOPS = [2, 9, 13, 5, 0, 11]
RESTART_LINKS0 = [Link(k, (2 * k + 1) % 6, rx=True) for k in range(7)]
RESTART_LINKS1 = [Link(3, 4, tx=True)]
RESTART_SLOTS = 4


def restart_asns(case):
    """A first and a second START_ASN whose counters, hopping index and ASN_HI all differ."""
    first = 0x21_0000_0000 + 7919 * case
    first += (4 - first % 5) % 5
    second = first + (1 << 32) + 1
    while second % 5 != 3 or second % 7 == first % 7 or second % 6 == first % 6:
        second += 1
    return first, second


async def write_start(node, start_asn, start_time):
    await node.write("SF0_LINKS", links_word(7, 0, start_asn % 7))
    await node.write("SF1_LINKS", links_word(1, 0, start_index(RESTART_LINKS1, start_asn % 5)))
    await node.write("START_ASN_LO", start_asn & 0xFFFFFFFF)
    await node.write("START_ASN_HI", start_asn >> 32 & 0xFF)
    await node.write("START_TIME_LO", start_time & 0xFFFFFFFF)
    await node.write("START_TIME_HI", start_time >> 32 & 0xFFFF)


async def start_in_cycle(node, landing, start_asn, lead):
    """Write a start whose command lands in cycle landing with START_TIME lead ticks ahead of it."""
    start_time = (node.nt_in_cycle(landing) + lead) & NT_MASK
    await write_start(node, start_asn, start_time)
    node.values["CTRL"] |= 1
    await node.write_in_cycle(landing - 1, REGISTERS["CTRL"].offset, node.values["CTRL"])
    return start_time


async def restart_after_cancel(dut, node, tmpl, body, cancel, point, lead, case):
    """Cancel a pending start point cycles after its command, restart with another ASN and check the new one."""
    ctrl = REGISTERS["CTRL"].offset
    first_asn, start_asn = restart_asns(case)
    tmpl = replace(tmpl, prefetch=1100 if lead == START_LEAD else 200)
    await node.write("PREFETCH", tmpl.prefetch)
    await node.clear_irq()
    queue = TxQueue()
    await queue_descriptor(node, queue, 0, body, 15)
    frames = Slotframes.start(start_asn, {0: (7, [l.word() for l in RESTART_LINKS0], start_asn % 7),
                                          1: (5, [l.word() for l in RESTART_LINKS1],
                                              start_index(RESTART_LINKS1, start_asn % 5))},
                              RESTART_HOPS, len(RESTART_HOPS))
    runner = SlotRunner(node, tmpl, frames, queue, start_asn, 0, {0: body})
    problems = []

    # first start and its cancel
    command = node.last_edge() + 40
    await start_in_cycle(node, command, first_asn, 2500)
    cancelled = command + point
    if cancel == "stop":
        node.values["CTRL"] &= ~1
        await node.write_in_cycle(cancelled - 1, ctrl, node.values["CTRL"])
    else:
        await node.step_in_cycle(cancelled, 300)
        node.values["CTRL"] &= ~1

    # second start soon after
    landing = cancelled + 24
    runner.start_time = await start_in_cycle(node, landing, start_asn, lead)
    dut._log.info("  first start ASN %#x in cycle %d, %s in cycle %d, second start ASN %#x in cycle %d, "
                  "lead %d, PREFETCH %d", first_asn, command, cancel, cancelled, start_asn, landing, lead,
                  tmpl.prefetch)
    state = await node.read("STATUS") & 3
    asn_lo = await node.read("ASN_LO")
    irq = await node.irq_status()
    ending = irq_mask("TIME_LOST") if cancel == "step" else 0
    if (state, asn_lo, irq) != (2, start_asn & 0xFFFFFFFF, ending):
        problems.append(f"after the second start: STATUS {state:#b}, ASN_LO {asn_lo:#x}, IRQ_STATUS "
                        f"{status_irqs(irq)}, expected PENDING, {start_asn & 0xFFFFFFFF:#x} and "
                        f"{status_irqs(ending) or 'nothing'}")

    # first prefetch within the setup bound, or at the prefetch instant
    status = REGISTERS["DESC0_STATUS"].offset
    if lead == START_LEAD:
        locked = await read_in_cycle(node, landing + 514, status) & 3
        if locked != LOCKED:
            problems.append(f"descriptor 0 state {locked} in cycle command + 514, expected LOCKED by the "
                            "first prefetch after a setup of at most 512 cycles")
    else:
        prefetch_edge = prefetch_cycle(node, tmpl, runner.start_time)
        before = await read_in_cycle(node, prefetch_edge - 1, status) & 3
        after = await read_in_cycle(node, prefetch_edge + 1, status) & 3
        if (before, after) != (QUEUED, LOCKED):
            problems.append(f"descriptor 0 state {before} in P - 1 and {after} in P + 1, expected QUEUED "
                            f"then LOCKED, P = cycle {prefetch_edge}")
    await node.clear_irq()

    # first slots against the model
    await runner.run(RESTART_SLOTS)
    await node.wait_nt(runner.begin(start_asn + RESTART_SLOTS), 100)
    try:
        runner.check(start_asn + RESTART_SLOTS)
    except AssertionError as error:
        problems.append(f"cells against the model: {error}")
    irq = await node.irq_status()
    state = await node.read("STATUS")
    asn_lo = await node.read("ASN_LO")
    expected = (irq_mask("STARTED", "TX_DONE"), 1, 3, (start_asn + RESTART_SLOTS) & 0xFFFFFFFF)
    if (irq, state & 3, state >> 3 & 3, asn_lo) != expected:
        problems.append(f"after {RESTART_SLOTS} slots: IRQ_STATUS {status_irqs(irq)}, STATUS {state:#x}, "
                        f"ASN_LO {asn_lo:#x}, expected STARTED and TX_DONE, RUNNING, SF_ACTIVE 0b11 and "
                        f"{expected[3]:#x}")
    await stop_schedule(node, tmpl)
    await node.write_raw(REGISTERS["DESC0_STATUS"].offset, FREE_COMMAND)
    return problems


async def restart_after_cancel_cases(dut, seed, cancel, points):
    env = await start_env(dut, seed=seed)
    node = env.nodes[0]
    tmpl = await configure(node)
    await node.set_hopping(RESTART_HOPS)
    await node.set_slotframe(0, 7, RESTART_LINKS0)
    await node.set_slotframe(1, 5, RESTART_LINKS1)
    body = frame_bodies(random.Random(seed), 1)[0]
    await node.write_frame(0, body)
    failures = []
    for case, (lead, point) in enumerate((lead, point) for lead in (START_LEAD, 4000) for point in points):
        name = f"{cancel} {point} cycles after the command, lead {lead}"
        dut._log.info("case %s", name)
        problems = await restart_after_cancel(dut, node, tmpl, body, cancel, point, lead, case)
        for problem in problems:
            dut._log.error("case %s: %s", name, problem)
            failures.append(f"{name}: {problem}")
        if not problems:
            dut._log.info("case %s passed", name)
    env.check_clean()
    assert not failures, "; ".join(failures)


@cocotb.test(**TIMEOUT)
async def test_restart_after_stop_in_setup(dut):
    """A pending start stopped 2 to 511 cycles into its setup, then a new start at START_LEAD and 4,000 ticks."""
    await restart_after_cancel_cases(dut, 54, "stop", [2, 40, 200, 511])


@cocotb.test(**TIMEOUT)
async def test_restart_after_step_in_setup(dut):
    """A pending start ended by a step 1 to 511 cycles into its setup, then a new start as above."""
    await restart_after_cancel_cases(dut, 55, "step", [1, 40, 200, 511])


# RUN cleared in each phase of a slot
def unicast(dsn, payload_length=20):
    return build_frame(DATA, dsn=dsn, dst_pan=PAN, dst=ADDR[1], src=ADDR[0], ar=True,
                       payload=bytes(range(payload_length)))


@cocotb.test(**TIMEOUT)
async def test_run_cleared_each_phase(dut):
    """Clear RUN before the prefetch, between it and the slot start, during TX and in the ACK window."""
    env = await start_env(dut, seed=61, nodes=2)
    a, b = env.nodes
    tmpl = await configure(a)
    await configure(b)
    for node in env.nodes:
        await node.set_hopping([8, 3])
    await a.set_slotframe(0, 1, [Link(0, 0, tx=True, neighbor=1)])
    await b.set_slotframe(0, 1, [Link(0, 0, rx=True)])
    await a.write("NBR1", ADDR[1] | 1 << 16)
    asn0 = 500
    time0 = (a.nt_of_fs(now_fs()) + 4000) & NT_MASK
    await b.start_schedule(asn0, time0)
    dsn = 1
    phases = ["before the prefetch", "between the prefetch and the slot start", "during the TX frame",
              "during the ACK window"]
    for phase in phases:
        # start A two slots ahead on B's slot grid
        asn = (b.nt_of_fs(now_fs()) - time0) // tmpl.slot_ticks + asn0 + 2
        start = tmpl.slot_start(time0, asn0, asn)
        bodies = [unicast(dsn), unicast(dsn + 1, 30)]
        dsn += 2
        for d, body in enumerate(bodies):
            await a.write_frame(d, body)
            await a.write(f"DESC{d}_QUEUE", queue_word(len(body), 1))
        attempts = len(a.radio.attempts)
        await a.start_schedule(asn, start)
        await a.wait_nt(start, 10)
        sfd = tmpl.tx_sfd(start)
        end = tmpl.frame_end(sfd, len(bodies[0]) + 2)
        at = {
            phases[0]: (start + tmpl.slot_ticks - tmpl.us_ticks * tmpl.prefetch - 600) & NT_MASK,
            phases[1]: (start + tmpl.slot_ticks - tmpl.us_ticks * tmpl.prefetch + 60) & NT_MASK,
            phases[2]: (sfd + 50) & NT_MASK,
            phases[3]: (tmpl.ack_open(end) + 20) & NT_MASK,
        }[phase]
        await a.wait_nt(at)
        dut._log.info("RUN cleared %s", phase)
        await a.write("RUN", 0)
        if phase == phases[1]:
            state1 = (await a.read("DESC1_STATUS")) & 3
            assert state1 == LOCKED, f"{phase}: descriptor 1 state {state1} after the prefetch, expected LOCKED"
        next_start = (start + tmpl.slot_ticks) & NT_MASK
        await a.wait_nt(next_start, -40)
        assert await a.read("RUNNING") == 1, f"{phase}: RUNNING fell before the slot end"
        await a.wait_nt(next_start, 40)
        assert await a.read("STATUS") & 3 == 0, f"{phase}: still running after the slot end"
        await a.wait_nt(next_start, tmpl.slot_ticks)
        sent = a.radio.attempts[attempts:]
        assert len(sent) == 1 and bytes(sent[0].frame.data) == host_air_bytes(bodies[0], len(bodies[0])), \
            f"{phase}: {len(sent)} frames sent, expected descriptor 0 alone"
        status0 = await a.read("DESC0_STATUS")
        status1 = await a.read("DESC1_STATUS")
        assert status0 & 0xFF == DONE | OK << 2, f"{phase}: DESC0_STATUS {status0:#x}, expected DONE OK"
        assert status1 & 0xFF == QUEUED, f"{phase}: DESC1_STATUS {status1:#x}, expected QUEUED with no retry"
        status = await a.irq_status()
        assert status & ~irq_mask("TX_DONE", "STARTED") == 0, f"{phase}: IRQ_STATUS {status_irqs(status)}"
        dut._log.info("%s: descriptor 0 acknowledged, descriptor 1 queued again, stopped at the slot end", phase)
        for d in range(2):
            await a.write_raw(REGISTERS[f"DESC{d}_STATUS"].offset, FREE_COMMAND)
        await a.clear_irq()
    for node in env.nodes:
        await node.write_raw(REGISTERS["RX_FULL"].offset, 0x7F)
    env.check_clean()


# Sync flag low while running
@cocotb.test(**TIMEOUT)
async def test_sync_low_while_running(dut):
    """With the sync flag low a node sends nothing but still receives, and delivers without ACK."""
    env = await start_env(dut, seed=62, nodes=2)
    a, b = env.nodes
    tmpl = await configure(a)
    await configure(b)
    for node in env.nodes:
        await node.set_hopping([10])
    await a.set_slotframe(0, 1, [Link(0, 0, tx=True, rx=True, neighbor=1)])
    await b.set_slotframe(0, 1, [Link(0, 0, rx=True)])
    await a.write("NBR1", ADDR[1] | 1 << 16)
    await b.write("NBR0", ADDR[0] | 1 << 16)
    body = unicast(9)
    await a.write_frame(0, body)
    asn0 = 900
    time0 = (a.nt_of_fs(now_fs()) + 4000) & NT_MASK
    for node in env.nodes:
        await node.start_schedule(asn0, time0)
    log_a = EdgeLog(a)
    await a.wait_nt(time0, 100)

    dut._log.info("sender's sync flag low: nothing sent, RX cells still listen")
    a.set_sync(0)
    await a.cycles(4)
    await a.write("DESC0_QUEUE", queue_word(len(body), 1))
    await a.wait_nt(tmpl.slot_start(time0, asn0, asn0 + 3), 3000)
    assert not a.radio.attempts, "a frame was sent with the sync flag low"
    assert log_a.rises, "rx_on did not rise in the RX option of the cell"
    status = await a.irq_status()
    assert status == irq_mask("STARTED", "SYNC_LOST"), f"IRQ_STATUS {status_irqs(status)}"
    assert (await a.read("DESC0_STATUS")) & 0xFF == QUEUED

    # The ACK decision is taken whether or not the ACK goes on air, so the
    # frame is delivered and recorded once, and its retry is acknowledged
    # from the record without a second delivery.
    dut._log.info("receiver's sync flag low: frame delivered, ACK withheld, retry acknowledged from the record")
    b.set_sync(0)
    a.set_sync(1)
    await a.wait_nt(tmpl.slot_start(time0, asn0, asn0 + 4))
    assert await b.read("SYNC") == 0
    await a.wait_nt(tmpl.slot_start(time0, asn0, asn0 + 5))
    b.set_sync(1)
    assert len(a.radio.attempts) == 1
    acks = [attempt.rise_edge for attempt in b.radio.attempts]
    assert not acks, f"node 1 sent an ACK with its sync flag low (valid rose at edges {acks})"
    first, data = await b.read_rx(0)
    assert data == body and first["asn"] == asn0 + 4, f"metadata {first}"
    await a.wait_nt(tmpl.slot_start(time0, asn0, asn0 + 7))
    assert await b.read("RX_FULL") == 1, "the retry was delivered a second time"
    status = await a.read("DESC0_STATUS")
    assert status & 3 == DONE and status >> 2 & 3 == OK and status >> 4 & 0xF == 1, \
        f"DESC0_STATUS {status:#x}, expected DONE OK after one retry"
    assert (await b.irq_status()) >> 6 & 1
    assert first["ack"] == 1, f"frame received with the sync flag low lacks the ACK decision: {first}"
    env.check_clean()


# Scan and join
def enhanced_beacon(src, asn_offset_holder):
    """Enhanced Beacon with a TSCH Synchronization IE; returns the body and the offset of its ASN."""
    header = build_frame(BEACON, dsn=0x10, dst_pan=None, src=src, src_pan=PAN, version=2, ie_present=True,
                         pan_compression=False)
    terminator = (0x7E << 7).to_bytes(2, "little")
    nested = (6 | 0x1A << 8).to_bytes(2, "little") + bytes(5) + bytes([1])
    payload_ie = (len(nested) | 1 << 11 | 1 << 15).to_bytes(2, "little") + nested
    body = header + terminator + payload_ie
    asn_offset_holder.append(len(header) + 2 + 2 + 2)
    return body


async def find_rx(node, body):
    """Metadata of the RX buffer that holds body."""
    full = await node.read("RX_FULL")
    for buffer in range(7):
        if full >> buffer & 1:
            meta, data = await node.read_rx(buffer)
            if data == body:
                return meta
    raise AssertionError(f"node {node.index}: no RX buffer holds the frame (RX_FULL {full:#x})")


async def keep_beacon_queued(node, tmpl, length, asn_offset):
    """Queue the beacon in descriptor 0 again each time it is done."""
    while True:
        await node.cycles(tmpl.slot_ticks // 2)
        if (await node.read("DESC0_STATUS")) & 3 == DONE:
            await node.write_raw(REGISTERS["DESC0_STATUS"].offset, FREE_COMMAND)
            await node.write("DESC0_QUEUE", queue_word(length, 15, asn_offset))


@cocotb.test(**TIMEOUT)
async def test_scan_and_join(dut):
    """Scan while stopped, RUN refused before lock, and a join from a beacon received after lock."""
    env = await start_env(dut, seed=71, nodes=2)
    joiner, parent = env.nodes
    soft = Soft(dut._log)
    tmpl = await configure(joiner)
    await configure(parent)
    hops = [6, 13, 2]
    for node in env.nodes:
        await node.set_hopping(hops)
    size = 5
    parent_links = [Link(0, 0, tx=True, sync=True, neighbor=15), Link(2, 1, tx=True, neighbor=0)]
    joiner_links = [Link(0, 0, rx=True), Link(2, 1, rx=True)]
    asn0 = 0x7_0000_1000
    await parent.set_slotframe(0, size, parent_links, start_index(parent_links, asn0 % size))
    holder = []
    beacon = enhanced_beacon(ADDR[1], holder)
    asn_offset = holder[0]
    await parent.write_frame(0, beacon)
    await parent.write("DESC0_QUEUE", queue_word(len(beacon), 15, asn_offset))
    time0 = (parent.nt_of_fs(now_fs()) + 4000) & NT_MASK
    await parent.start_schedule(asn0, time0)
    cocotb.start_soon(keep_beacon_queued(parent, tmpl, len(beacon), asn_offset))

    # the joiner scans unlocked, on a time of its own
    joiner.set_sync(0)
    joiner.step(123_456)
    await joiner.write("SCAN_CHANNEL", hops[0])
    await joiner.write("SCAN", 1)
    await joiner.cycles(4)
    assert joiner.radio.rx_on and joiner.radio.channel == hops[0], "not listening on SCAN_CHANNEL"

    dut._log.info("unicast AR frame to the scanning node: delivered with SCAN set, no ACK")
    probe = build_frame(DATA, dsn=3, dst_pan=PAN, dst=ADDR[0], src=0x0099, ar=True, payload=b"scan")
    from dv.model.tsch.frames import with_fcs
    attempts = len(joiner.radio.attempts)
    env.air.inject(0, with_fcs(probe), hops[0], now_fs() + 2000 * TICK_FS)
    await joiner.cycles(2000 + 400)
    meta = await find_rx(joiner, probe)
    assert meta["scan"] == 1 and meta["ack"] == 0 and meta["asn"] == 0, f"{meta}"
    assert len(joiner.radio.attempts) == attempts, "an ACK was sent in scan mode"

    dut._log.info("RUN while the sync flag is low is refused")
    await joiner.start_schedule(asn0, (joiner.nt_of_fs(now_fs()) + 5000) & NT_MASK)
    status = await joiner.irq_status()
    assert status & irq_mask("RUN_REFUSED"), f"IRQ_STATUS {status_irqs(status)}"
    assert await joiner.read("CTRL") & 1 == 0
    joiner.values["CTRL"] &= ~1
    assert joiner.radio.rx_on, "scan ended on a refused start"

    # lock: the TSU steps to the network's time, then raises its flag
    await joiner.wait_nt(tmpl.slot_start(time0, asn0, asn0 + 7))
    joiner.step(-123_456)
    await joiner.cycles(3)
    joiner.set_sync(1)
    await joiner.cycles(3)
    await joiner.write_raw(REGISTERS["RX_FULL"].offset, await joiner.read("RX_FULL"))
    await joiner.clear_irq()
    lock_edge = joiner.last_edge()
    dut._log.info("joiner locked at edge %d, waiting for a beacon", lock_edge)

    # first beacon delivered after the lock
    for _ in range(40):
        await joiner.wait_nt(joiner.nt_of_fs(now_fs()), tmpl.slot_ticks)
        full = await joiner.read("RX_FULL")
        if full:
            break
    assert full, "no beacon heard within 40 slots"
    buffer = (full & -full).bit_length() - 1
    meta, data = await joiner.read_rx(buffer)
    assert meta["scan"] == 1 and data[:len(beacon)][:3] == beacon[:3], f"{meta}"
    a = int.from_bytes(data[asn_offset:asn_offset + 5], "little")
    t = meta["sfd_time"]
    s = (t - tmpl.us_ticks * tmpl.tx_offset) & NT_MASK
    dut._log.info("beacon of ASN %#x, SFD time %#x, channel %d", a, t, meta["channel"])
    soft.expect(meta["channel"] == channel_of(a, hops, 3, 0),
                f"scan metadata CHANNEL {meta['channel']}, the beacon came on SCAN_CHANNEL {channel_of(a, hops, 3, 0)}")

    # start per the integration guide
    now = joiner.nt_of_fs(now_fs())
    k = 1
    while signed48(s + k * tmpl.slot_ticks - now) < START_LEAD + 800:
        k += 1
    start_asn, start_time = a + k, (s + k * tmpl.slot_ticks) & NT_MASK
    await joiner.set_slotframe(0, size, joiner_links, start_index(joiner_links, start_asn % size))
    await joiner.write("START_ASN_LO", start_asn & 0xFFFFFFFF)
    await joiner.write("START_ASN_HI", start_asn >> 32)
    await joiner.write("START_TIME_LO", start_time & 0xFFFFFFFF)
    await joiner.write("START_TIME_HI", start_time >> 32)
    joiner.values["CTRL"] = (joiner.values["CTRL"] | 1) & ~2
    await joiner.write_raw(REGISTERS["CTRL"].offset, joiner.values["CTRL"])
    await joiner.write_raw(REGISTERS["RX_FULL"].offset, 0x7F)
    expected_start = tmpl.slot_start(time0, asn0, start_asn)
    assert abs(((start_time - expected_start + (1 << 47)) & NT_MASK) - (1 << 47)) <= 100, \
        "computed START_TIME is off the parent's slot grid"

    # a unicast frame from the parent lands in the joiner's own cell
    body = build_frame(DATA, dsn=0x33, dst_pan=PAN, dst=ADDR[0], src=ADDR[1], ar=True, payload=b"joined")
    await parent.write("NBR0", ADDR[0] | 1 << 16)
    await parent.write_frame(1, body)
    await parent.write("DESC1_QUEUE", queue_word(len(body), 0))
    for _ in range(4 * size):
        await parent.cycles(tmpl.slot_ticks)
        if (await parent.read("DESC1_STATUS")) & 3 == DONE:
            break
    status = await parent.read("DESC1_STATUS")
    assert status & 0xF == DONE | OK << 2 and status >> 4 & 0xF == 0, f"parent DESC1_STATUS {status:#x}"
    meta = await find_rx(joiner, body)
    sent = [f for f in env.air.frames if f.tx == 1 and f.psdu[:-2] == body][0]
    cell_asn = start_asn + int((parent.ticks_of_fs(sent.sfd_fs) - start_time) // tmpl.slot_ticks)
    assert meta["scan"] == 0 and meta["ack"] == 1 and meta["asn"] == cell_asn, f"{meta}, cell ASN {cell_asn:#x}"
    assert (await joiner.irq_status()) & irq_mask("STARTED")
    dut._log.info("joined at ASN %#x, the parent's frame of ASN %#x acknowledged in the joiner's cell",
                  start_asn, meta["asn"])
    env.check_clean()
    soft.check()


# TSU frames
def tsu_frame(seq):
    body = build_frame(DATA, dsn=seq, dst_pan=PAN, dst=0xFFFF, src=ADDR[0], payload=bytes([0xC0, seq]) * 6)
    from dv.model.tsch.frames import air_bytes, with_fcs
    return air_bytes(with_fcs(body))


@cocotb.test(**TIMEOUT)
async def test_tsu_frames_refused(dut):
    """TSU frames refused at once while stopped and scanning, and after SYNC_HOLD_MAX slots without a SYNC cell."""
    env = await start_env(dut, seed=81)
    node = env.nodes[0]
    tmpl = await configure(node)
    hold_max, sync_be = 6, 3
    await node.write("CSMA", csma_word(sync_be=sync_be, sync_hold_max=hold_max))
    await node.set_hopping([1, 5, 9])
    queue = TxQueue()
    queue.csma.sync_be, queue.csma.sync_hold_max = sync_be, hold_max
    seq = 1

    dut._log.info("offer while stopped")
    offer = node.tsu.offer(tsu_frame(seq))
    queue.lfsr.draw(sync_be)
    await node.tsu.wait_done()
    assert offer.abort_edge == offer.offer_edge + 1 and offer.start_edge is None and offer.taken == 0, \
        f"stopped: offered at {offer.offer_edge}, refused at {offer.abort_edge}"
    dut._log.info("offer while scanning")
    await node.write("SCAN", 1)
    offer = node.tsu.offer(tsu_frame(seq + 1))
    queue.lfsr.draw(sync_be)
    await node.tsu.wait_done()
    assert offer.abort_edge == offer.offer_edge + 1 and offer.start_edge is None
    await node.write("SCAN", 0)

    dut._log.info("schedule without a SYNC TX link: refused after %d slots", hold_max)
    links = [Link(0, 0, tx=True, neighbor=15), Link(1, 1, rx=True), Link(2, 2, tx=True, rx=True, neighbor=3)]
    size = 3
    await node.set_slotframe(0, size, links, 0)
    start_asn = 3000
    frames = Slotframes.start(start_asn, {0: (size, [l.word() for l in links], 0)}, [1, 5, 9], 3)
    start_time = (node.nt_of_fs(now_fs()) + 4000) & NT_MASK
    runner = SlotRunner(node, tmpl, frames, queue, start_asn, start_time)
    await node.start_schedule(start_asn, start_time)
    offers = []

    async def offer_once(runner, asn, plan):
        if asn == start_asn + 1:
            offers.append(runner.offer_tsu(tsu_frame(seq + 2)))

    await runner.run(hold_max + 3, offer_once)
    (kind, asn, edge), = runner.tsu_events
    offer = offers[0]
    assert kind == "refuse" and offer.abort_edge == edge and offer.start_edge is None, \
        f"no SYNC cell: refused at edge {offer.abort_edge}, model {kind} at edge {edge} (plan of ASN {asn:#x})"
    runner.check(start_asn + hold_max + 3)
    await stop_schedule(node, tmpl)
    env.check_clean()


async def sync_cell_node(dut, seed):
    env = await start_env(dut, seed=seed)
    node = env.nodes[0]
    tmpl = await configure(node)
    await node.write("CSMA", csma_word(sync_be=2, sync_hold_max=64))
    await node.set_hopping([1, 5, 9])
    queue = TxQueue()
    queue.csma.sync_be, queue.csma.sync_hold_max = 2, 64
    return env, node, tmpl, queue


def check_grants(dut, node, runner, offers):
    grants = [event for event in runner.tsu_events if event[0] == "grant"]
    assert len(grants) == len(offers), f"{len(grants)} grants in the model for {len(offers)} offers"
    for offer, (_, asn, edge) in zip(offers, grants):
        attempt = next(a for a in node.radio.attempts if a.rise_edge == edge)
        assert offer.abort_edge is None and offer.start_edge == attempt.start_edge, \
            f"TSU offer granted for ASN {asn:#x}: start at {offer.start_edge}, radio start {attempt.start_edge}"
        assert offer.first_ready_edge >= edge, f"TSU saw ready at {offer.first_ready_edge}, valid rose at {edge}"
        dut._log.info("TSU frame offered at edge %d granted for ASN %#x", offer.offer_edge, asn)


@cocotb.test(**TIMEOUT)
async def test_tsu_frames_granted(dut):
    """TSU frames granted in the SYNC TX cell after their LFSR window, ahead of a host broadcast."""
    env, node, tmpl, queue = await sync_cell_node(dut, 82)
    dut._log.info("SYNC TX cells: offers granted after their windows, ahead of a host broadcast")
    links = [Link(0, 0, tx=True, sync=True, neighbor=15), Link(1, 1, rx=True)]
    size = 2
    await node.set_slotframe(0, size, links, 0)
    start_asn = 8000
    frames = Slotframes.start(start_asn, {0: (size, [l.word() for l in links], 0)}, [1, 5, 9], 3)
    bodies = frame_bodies(random.Random(81))
    for d in range(2):
        await node.write_frame(d, bodies[d])
    start_time = (node.nt_of_fs(now_fs()) + 4000) & NT_MASK
    runner = SlotRunner(node, tmpl, frames, queue, start_asn, start_time, bodies)
    await node.start_schedule(start_asn, start_time)
    offers = []
    next_offer = [start_asn + 1]

    async def offers_in_turn(runner, asn, plan):
        waiting = node.tsu.current is not None
        if asn >= next_offer[0] and not waiting and runner.tsu is None and len(offers) < 4:
            offers.append(runner.offer_tsu(tsu_frame(0x20 + len(offers))))
            if runner.tsu.window == 0 and queue.descriptors[0].state == 0:
                # two broadcasts wait for the SYNC cell that the TSU frame takes
                await queue_descriptor(node, queue, 0, bodies[0], 15)
                await queue_descriptor(node, queue, 1, bodies[1], 15)
            next_offer[0] = asn + 2

    await runner.run(44, offers_in_turn)
    runner.check(start_asn + 44)
    assert runner.tsu_ahead, "no TSU frame met a waiting host broadcast in its SYNC cell"
    assert len(offers) == 4
    check_grants(dut, node, runner, offers)
    host_slots = [e[0] for e in runner.tx_expected if e[3] != "tsu"]
    dut._log.info("host broadcasts went in ASNs %s", [hex(x) for x in host_slots])
    env.check_clean()


@cocotb.test(**TIMEOUT)
async def test_tsu_flood_after_restart(dut):
    """A TSU frame granted, refused at once after a stop, and granted again after the restart."""
    env, node, tmpl, queue = await sync_cell_node(dut, 83)
    links = [Link(0, 0, tx=True, sync=True, neighbor=15), Link(1, 1, rx=True)]
    size = 2
    await node.set_slotframe(0, size, links, 0)
    start_asn = 9000
    for attempt in range(2):
        if attempt:
            dut._log.info("offer while stopped, then a restart")
            offer = node.tsu.offer(tsu_frame(0x30))
            queue.lfsr.draw(queue.csma.sync_be)
            await node.tsu.wait_done()
            assert offer.abort_edge == offer.offer_edge + 1 and offer.start_edge is None
        first = start_asn + 100 * attempt
        frames = Slotframes.start(first, {0: (size, [l.word() for l in links], 0)}, [1, 5, 9], 3)
        start_time = (node.nt_of_fs(now_fs()) + 4000) & NT_MASK
        runner = SlotRunner(node, tmpl, frames, queue, first, start_time)
        await node.start_schedule(first, start_time)
        offers = []

        async def offer_once(runner, asn, plan):
            if asn == first + 1:
                offers.append(runner.offer_tsu(tsu_frame(0x31 + attempt)))

        await runner.run(12, offer_once)
        runner.check(first + 12)
        check_grants(dut, node, runner, offers)
        assert offers[0].end_edge is not None and offers[0].abort_edge is None, "TSU frame not sent"
        await stop_schedule(node, tmpl)
    env.check_clean()


# Reset in mid-traffic
async def reset_node(env, node, check_access=True):
    """Reset a node together with its radio and TSU, and access it in the first cycle after reset."""
    attempt = node.radio.attempt
    if attempt is not None and attempt.frame is not None and not attempt.done:
        # the shared reset also stops the radio, so the frame on air ends here
        frame = attempt.frame
        frame.truncated, frame.end_fs = True, now_fs()
        env.air.end(frame)
    release = await node.reset(cycles=3)
    if check_access:
        value, error, waits = await node.access(REGISTERS["SHORT_ADDR"].offset, now=True)
        assert (value, error, waits) == (0xFFFE, 0, 0), f"first-cycle read gave {value:#x}, {error}, {waits}"
    return release


@cocotb.test(**TIMEOUT)
async def test_reset_mid_traffic(dut):
    """Reset during the node's own frame, during its ACK and during a TSU frame; traffic then resumes."""
    seed = cocotb.RANDOM_SEED
    env = await start_env(dut, seed=seed, nodes=2)
    a, b = env.nodes
    tmpl = template()
    hops = [11, 2]
    asn0 = 0x100
    time0 = (a.nt_of_fs(now_fs()) + 8000) & NT_MASK

    async def bring_up(node, first_asn):
        await configure(node, tmpl)
        await node.set_hopping(hops)
        if node is a:
            await node.set_slotframe(0, 1, [Link(0, 0, tx=True, sync=True, neighbor=1)])
            await node.write("NBR1", ADDR[1] | 1 << 16)
        else:
            await node.set_slotframe(0, 1, [Link(0, 0, rx=True)])
            await node.write("NBR0", ADDR[0] | 1 << 16)
        await node.start_schedule(first_asn, tmpl.slot_start(time0, asn0, first_asn))

    async def next_slot(node):
        asn = (node.nt_of_fs(now_fs()) - time0) // tmpl.slot_ticks + asn0 + 2
        return asn, tmpl.slot_start(time0, asn0, asn)

    await bring_up(a, asn0)
    await bring_up(b, asn0)
    dsn = [0x70]

    async def send(wait_done=True):
        body = unicast(dsn[0], 40)
        dsn[0] += 1
        await a.write_frame(0, body)
        await a.write("DESC0_QUEUE", queue_word(len(body), 1))
        return body

    async def expect_delivery(body):
        for _ in range(6):
            await a.cycles(tmpl.slot_ticks)
            if (await a.read("DESC0_STATUS")) & 3 == DONE:
                break
        status = await a.read("DESC0_STATUS")
        assert status & 0xF == DONE | OK << 2, f"DESC0_STATUS {status:#x} after traffic resumed"
        full = await b.read("RX_FULL")
        assert full, "receiver holds no frame"
        buffer = (full & -full).bit_length() - 1
        _, data = await b.read_rx(buffer)
        assert data == body
        await b.write_raw(REGISTERS["RX_FULL"].offset, 0x7F)
        await a.write_raw(REGISTERS["DESC0_STATUS"].offset, FREE_COMMAND)

    dut._log.info("reset of the sender during its own frame")
    await send()
    while not a.radio.attempt or not a.radio.attempt.frame or len(a.radio.attempt.frame.data) < 10:
        await a.cycles(1)
    await reset_node(env, a)
    assert not int(a.h["tsch_radio_tx_valid"].value)
    asn, _ = await next_slot(b)
    await bring_up(a, asn)
    await expect_delivery(await send())

    dut._log.info("reset of the receiver during its ACK")
    await send()
    while not b.radio.attempt or not b.radio.attempt.frame or len(b.radio.attempt.frame.data) < 4:
        await b.cycles(1)
    await reset_node(env, b)
    assert (await b.read("RX_FULL")) == 0
    asn, _ = await next_slot(a)
    await bring_up(b, asn)
    for _ in range(8):
        await a.cycles(tmpl.slot_ticks)
        if (await a.read("DESC0_STATUS")) & 3 == DONE:
            break
    status = await a.read("DESC0_STATUS")
    assert status & 3 == DONE, f"DESC0_STATUS {status:#x}"
    await a.write_raw(REGISTERS["DESC0_STATUS"].offset, FREE_COMMAND)
    await b.write_raw(REGISTERS["RX_FULL"].offset, 0x7F)
    await expect_delivery(await send())

    dut._log.info("reset of the sender during a TSU frame")
    offer = a.tsu.offer(tsu_frame(0x44))
    while offer.taken < 8 and offer.abort_edge is None:
        await a.cycles(1)
    assert offer.abort_edge is None, "TSU frame refused in a SYNC TX cell"
    await reset_node(env, a)
    assert a.tsu.current is None and not int(a.h["tsch_tsu_tx_ready"].value)
    asn, start = await next_slot(b)
    await bring_up(a, asn)
    await a.wait_nt(start, 100)
    offer = a.tsu.offer(tsu_frame(0x45))
    await a.tsu.wait_done()
    assert offer.abort_edge is None and offer.start_edge is not None, "TSU frame not sent after the reset"
    await b.write_raw(REGISTERS["RX_FULL"].offset, 0x7F)
    await expect_delivery(await send())
    env.check_clean()


# Default template
@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_default_template_tx_instant(dut):
    """Three slots at the default template scaled to US_TICKS 8, TX SFD at slot start + TX offset."""
    env = await start_env(dut, seed=91, nodes=2, ppm=[+180, -180])
    sender, receiver = env.nodes
    from dv.model.tsch.schedule import Template
    tmpl = Template(us_ticks=8, byte_ticks=256, tx_lead=202, tx_lead_cca=302, rx_latency=RX_LATENCY)
    for node in env.nodes:
        await configure(node, tmpl)
        await node.set_hopping([3, 8, 14])
    await sender.set_slotframe(0, 1, [Link(0, 0, tx=True, neighbor=1)])
    await receiver.set_slotframe(0, 1, [Link(0, 0, rx=True)])
    await sender.write("NBR1", ADDR[1] | 1 << 16)
    bodies = [unicast(0x90 + d, 100) for d in range(3)]
    for d, body in enumerate(bodies):
        await sender.write_frame(d, body)
        await sender.write(f"DESC{d}_QUEUE", queue_word(len(body), 1))
    asn0 = 0x55
    time0 = (sender.nt_of_fs(now_fs()) + 4000) & NT_MASK
    for node in env.nodes:
        await node.start_schedule(asn0, time0)
    for slot in range(3):
        frame = await env.air.wait_frame(tx=0, timeout_ticks=2 * tmpl.slot_ticks)
        begin = tmpl.slot_start(time0, asn0, asn0 + slot)
        error = float(sender.ticks_of_fs(frame.sfd_fs) - tmpl.tx_sfd(begin))
        dut._log.info("slot %d: TX SFD %+.1f ticks from slot start + TX offset", slot, error)
        assert abs(error) <= 80, f"slot {slot}: TX SFD {error:+.1f} ticks off, more than 1 us"
        assert frame.channel == [3, 8, 14][(asn0 + slot) % 3]
    await sender.wait_nt(tmpl.slot_start(time0, asn0, asn0 + 3))
    for d in range(3):
        status = await sender.read(f"DESC{d}_STATUS")
        assert status & 0xF == DONE | OK << 2, f"DESC{d}_STATUS {status:#x}"
    env.check_clean()
