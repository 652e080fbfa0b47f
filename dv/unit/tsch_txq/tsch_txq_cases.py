"""cocotb tests of cty_tsch_txq.

TxqModel below is written from the interface specification (TX queue, LFSR,
TSU frames in SYNC cells, ACK decision and Requests that meet). The bench
compares every output of the unit with it in every cycle, and the directed
tests also check the values that the specification gives by hand.
"""

import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

TICK_NS = 12.5
NUM_DESC = 4
NUM_NBR = 8
QUEUES = NUM_NBR + 1
NBR_ANY = 15
FRAME_MAX = 125
LFSR_RESET = 0xACE1
LFSR_TAPS = 0xB400

FREE, QUEUED, LOCKED, DONE = range(4)
OK, R_NO_ACK, R_CCA_FAIL = range(3)
NOT_SENT, SENT, ACK_OK, NO_ACK, CCA_BUSY = range(5)
STATE_NAMES = ("FREE", "QUEUED", "LOCKED", "DONE")


def lfsr_step(state):
    """One step of the 16-bit Galois LFSR of the specification."""
    out = state & 1
    state >>= 1
    return state ^ LFSR_TAPS if out else state


def exponent(value):
    """MIN_BE, MAX_BE and SYNC_BE above 7 act as 7."""
    return min(value, 7)


def queue_of(neighbor):
    return NUM_NBR if neighbor == NBR_ANY else neighbor & 7


@dataclass
class Cfg:
    min_be: int = 1
    max_be: int = 7
    max_retries: int = 3
    sync_be: int = 2
    sync_hold_max: int = 64


@dataclass
class Cell:
    tx: bool = False
    rx: bool = False
    shared: bool = False
    sync: bool = False
    neighbor: int = 0
    channel: int = 0
    slotframe: int = 0
    valid: bool = True
    # Queues that the candidates of the slot count down, and whether one of
    # them is a SYNC TX link; None gives those of this cell alone
    countdown: int = None
    sync_candidate: bool = None

    def bits(self):
        """The cell as the plan carries it, without the countdown."""
        return (int(self.valid) << 13 | self.slotframe << 12 | int(self.tx) << 11
                | int(self.rx) << 10 | int(self.shared) << 9 | int(self.sync) << 8
                | self.neighbor << 4 | self.channel)

    def served(self):
        return set(range(QUEUES)) if self.neighbor == NBR_ANY else {self.neighbor & 7}

    def countdown_mask(self):
        if self.countdown is not None:
            return self.countdown
        if self.valid and self.tx and self.shared:
            return sum(1 << q for q in self.served())
        return 0

    def sync_candidate_bit(self):
        if self.sync_candidate is not None:
            return bool(self.sync_candidate)
        return self.valid and self.tx and self.sync


@dataclass
class Outcome:
    desc: int = 0
    kind: int = SENT
    shared: bool = False
    corr: int = 0
    tsu: bool = False


@dataclass
class Inputs:
    cmd: tuple = None
    nbr: tuple = None
    seed: int = None
    outcome: Outcome = None
    prefetch: bool = False
    cell: Cell = None
    slot_start: bool = False
    stopped: bool = False
    time_lost: bool = False
    dup: tuple = (0, 0)
    record: tuple = None
    running: bool = False
    pending: bool = False
    tsu_valid: bool = False


@dataclass
class Expected:
    ready: int = 0
    window_zero: int = 0
    tsu_eligible: int = 0
    refused: int = 0
    tx_done: int = 0
    tsu_abort: int = 0
    dup_known: int = 0
    dup_index: int = 0
    dup_duplicate: int = 0


@dataclass
class Desc:
    state: int = FREE
    result: int = OK
    retries: int = 0
    corr: int = 0
    neighbor: int = 0
    length: int = 0
    asn_offset: int = 0
    order: int = 0


@dataclass
class Entry:
    key: int = 0
    valid: bool = False
    be: int = 1
    window: int = 0
    record: bool = False
    dsn: int = 0


@dataclass
class Plan:
    cell: int = 0
    frame: bool = False
    tsu: bool = False
    desc: int = 0


class TxqModel:
    """Descriptors, neighbor entries, LFSR and TSU frame of the specification."""

    def __init__(self):
        self.events = {}
        self.reset()

    def reset(self):
        self.desc = [Desc() for _ in range(NUM_DESC)]
        self.entry = [Entry() for _ in range(QUEUES)]
        self.lfsr = LFSR_RESET
        self.order = 0
        self.tsu_state = "idle"
        self.tsu_window = 0
        self.tsu_hold = 0
        self.tsu_prev = False
        self.tsu_abort_q = False
        self.plan_valid = False
        self.plan = Plan()

    def count(self, name):
        self.events[name] = self.events.get(name, 0) + 1

    def heads(self):
        """Head of every queue: its oldest QUEUED or LOCKED descriptor."""
        heads = {}
        for d, desc in enumerate(self.desc):
            if desc.state in (QUEUED, LOCKED):
                q = queue_of(desc.neighbor)
                if q not in heads or desc.order < self.desc[heads[q]].order:
                    heads[q] = d
        return heads

    def offer(self):
        ready = 0
        for q, d in self.heads().items():
            if self.desc[d].state == QUEUED:
                ready |= 1 << q
        window_zero = sum(1 << q for q in range(QUEUES) if self.entry[q].window == 0)
        tsu = int(self.tsu_state == "wait" and self.tsu_window == 0)
        return ready, window_zero, tsu

    def draw(self, exp):
        self.lfsr = lfsr_step(self.lfsr)
        return self.lfsr & ((1 << exp) - 1)

    def answer(self, key, dsn):
        for n in range(NUM_NBR):
            entry = self.entry[n]
            if entry.valid and entry.key == key:
                return 1, n, int(entry.record and entry.dsn == dsn)
        return 0, 0, 0

    def step(self, cfg, inp):
        """Advance one cycle; returns the combinational outputs of the cycle."""
        exp = Expected()
        exp.ready, exp.window_zero, exp.tsu_eligible = self.offer()
        exp.dup_known, exp.dup_index, exp.dup_duplicate = self.answer(*inp.dup)
        heads = self.heads()
        start = [desc.state for desc in self.desc]
        min_be = exponent(cfg.min_be)
        max_be = exponent(cfg.max_be)

        # An LFSR_SEED write wins, and the draws of its cycle step from the seed
        if inp.seed is not None:
            self.lfsr = inp.seed or LFSR_RESET
            self.count("seed")

        # Plan of the prefetch cycle, from the state at its start
        lock = None
        grant = False
        countdown = set()
        cell = inp.cell if inp.cell is not None else Cell(valid=False)
        tx_cell = inp.prefetch and cell.valid and cell.tx
        if tx_cell:
            served = cell.served()
            if cell.sync and exp.tsu_eligible:
                grant = True
            else:
                eligible = [heads[q] for q in served if q in heads
                            and self.desc[heads[q]].state == QUEUED
                            and (not cell.shared or self.entry[q].window == 0)]
                if eligible:
                    lock = min(eligible, key=lambda d: self.desc[d].order)

        # Every shared TX candidate of the slot counts down the queues it serves
        if inp.prefetch:
            mask = cell.countdown_mask()
            for q in range(QUEUES):
                queued = any(desc.state == QUEUED and queue_of(desc.neighbor) == q
                             for desc in self.desc)
                if mask >> q & 1 and queued and self.entry[q].window > 0:
                    countdown.add(q)

        # Host command, judged on the state at the start of the cycle
        queue_cmd = None
        free_cmd = None
        if inp.cmd is not None:
            if inp.cmd[0] == "queue":
                _, d, neighbor, length, asn_offset = inp.cmd
                fields_ok = (1 <= length <= FRAME_MAX and (neighbor < 8 or neighbor == NBR_ANY)
                             and (asn_offset == 0 or 3 <= asn_offset <= length - 5))
                if start[d] == FREE and fields_ok:
                    queue_cmd = inp.cmd
                else:
                    exp.refused = 1
            else:
                d = inp.cmd[1]
                if start[d] == LOCKED or (start[d] == QUEUED and lock == d):
                    exp.refused = 1
                    if lock == d:
                        self.count("free_meets_lock")
                elif start[d] in (QUEUED, DONE):
                    free_cmd = d
        if exp.refused:
            self.count("refused")

        # Outcome of a host frame, whose draw takes the first LFSR step
        out_backoff = None
        drew = False
        if inp.outcome is not None and not inp.outcome.tsu and start[inp.outcome.desc] == LOCKED:
            o = inp.outcome
            desc = self.desc[o.desc]
            q = queue_of(desc.neighbor)
            self.count(f"outcome{o.kind}")
            if inp.prefetch:
                self.count("outcome_in_prefetch")
            if o.kind in (SENT, ACK_OK):
                desc.state = DONE
                desc.result = OK
                if o.kind == ACK_OK:
                    desc.corr = o.corr
                exp.tx_done |= 1 << o.desc
                out_backoff = (q, min_be, 0)
            elif o.kind in (NO_ACK, CCA_BUSY):
                last = desc.retries >= cfg.max_retries
                desc.retries = min(desc.retries + 1, 15)
                if last:
                    desc.state = DONE
                    desc.result = R_NO_ACK if o.kind == NO_ACK else R_CCA_FAIL
                    exp.tx_done |= 1 << o.desc
                    self.count("retry_limit")
                else:
                    desc.state = QUEUED
                if o.shared:
                    be = min(self.entry[q].be + 1, max_be)
                    out_backoff = (q, be, self.draw(be))
                    drew = True
                    self.count("outcome_draw")
                    if inp.seed is not None:
                        self.count("seed_meets_draw")
            else:
                desc.state = QUEUED

        # Descriptor moves of the host and the plan
        if queue_cmd is not None:
            _, d, neighbor, length, asn_offset = queue_cmd
            self.desc[d] = Desc(state=QUEUED, neighbor=neighbor, length=length,
                                asn_offset=asn_offset, order=self.order)
            self.order += 1
        if free_cmd is not None:
            self.desc[free_cmd].state = FREE
        if lock is not None:
            self.desc[lock].state = LOCKED
            self.count("lock")

        # Backoff: host write, then outcome, then countdown
        write_index = inp.nbr[0] if inp.nbr is not None else None
        for q in range(QUEUES):
            entry = self.entry[q]
            if q == write_index:
                if q in countdown or (out_backoff is not None and out_backoff[0] == q):
                    self.count("write_meets_backoff")
                entry.be, entry.window = min_be, 0
            elif out_backoff is not None and out_backoff[0] == q:
                entry.be, entry.window = out_backoff[1], out_backoff[2]
            elif q in countdown:
                entry.window -= 1
                self.count("countdown")

        # TSU frame
        offer = inp.tsu_valid and not self.tsu_prev
        live = inp.running and not inp.stopped
        abort_next = False
        if self.tsu_state == "wait":
            if inp.stopped:
                abort_next = True
                self.tsu_state = "idle"
                self.count("tsu_stop_refused")
            elif not inp.tsu_valid:
                self.tsu_state = "idle"
            elif grant:
                # The sequencer owns the frame from here on
                self.tsu_state = "idle"
                self.count("tsu_grant")
            elif inp.prefetch:
                self.tsu_hold = min(self.tsu_hold + 1, 255)
                if cell.sync_candidate_bit() and self.tsu_window > 0:
                    self.tsu_window -= 1
                    self.count("tsu_countdown")
                if self.tsu_hold >= cfg.sync_hold_max:
                    abort_next = True
                    self.tsu_state = "idle"
                    self.count("tsu_hold_refused")
        if offer:
            if drew:
                self.count("offer_meets_draw")
            if inp.seed is not None:
                self.count("seed_meets_draw")
            window = self.draw(exponent(cfg.sync_be))
            if live:
                self.tsu_state = "wait"
                self.tsu_window = window
                self.tsu_hold = 0
                self.count("tsu_offer")
            else:
                abort_next = True
                self.tsu_state = "idle"
                self.count("tsu_offer_refused")
        exp.tsu_abort = int(self.tsu_abort_q)
        self.tsu_abort_q = abort_next
        self.tsu_prev = inp.tsu_valid

        # Neighbor entries and records; a host write wins over a record
        if inp.record is not None and inp.record[0] != write_index:
            self.entry[inp.record[0]].record = True
            self.entry[inp.record[0]].dsn = inp.record[1]
        if inp.nbr is not None:
            index, key, valid = inp.nbr
            entry = self.entry[index]
            entry.key, entry.valid, entry.record = key, bool(valid), False

        # Plan register
        self.plan_valid = inp.prefetch
        if inp.prefetch:
            self.plan = Plan(cell=cell.bits() if inp.cell is not None else 0,
                             frame=grant or lock is not None, tsu=grant,
                             desc=lock if lock is not None else 0)
        return exp


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def signed12(value):
    return value - 4096 if value & 0x800 else value


class Bench:
    """Drives cty_tsch_txq cycle by cycle and compares it with TxqModel."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = TxqModel()
        self.cfg = Cfg()
        self.running = False
        self.pending = False
        self.tsu_valid = False
        self.now = 0
        self.checking = False
        self.last = None

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, TICK_NS, unit="ns").start())
        await self.reset()

    async def reset(self, cycles=3):
        """Hold reset for some cycles, then release it right after a clock edge.

        The next call of cycle() drives the first cycle after reset.
        """
        dut = self.dut
        self.checking = False
        dut.rst_n.value = 0
        self.running = False
        self.pending = False
        self.tsu_valid = False
        self.clear_inputs()
        self.drive_levels()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.reset()
        self.checking = True

    def clear_inputs(self):
        dut = self.dut
        for name in ("cmd_queue", "cmd_free", "cmd_desc", "cmd_neighbor", "cmd_length",
                     "cmd_asn_offset", "nbr_write", "nbr_index", "nbr_key", "nbr_valid",
                     "seed_write", "seed_value", "ev_slot_start", "ev_prefetch", "ev_time_lost",
                     "ev_stopped", "cell_valid", "cell_slotframe", "cell_tx", "cell_rx",
                     "cell_shared", "cell_sync", "cell_neighbor", "cell_channel",
                     "cell_countdown", "cell_sync_candidate", "out_valid", "out_tsu", "out_desc",
                     "out_shared", "out_kind", "out_corr", "dup_valid", "dup_key", "dup_dsn",
                     "rec_valid", "rec_index", "rec_dsn"):
            getattr(dut, name).value = 0

    def drive_levels(self):
        dut = self.dut
        dut.min_be.value = self.cfg.min_be
        dut.max_be.value = self.cfg.max_be
        dut.max_retries.value = self.cfg.max_retries
        dut.sync_be.value = self.cfg.sync_be
        dut.sync_hold_max.value = self.cfg.sync_hold_max
        dut.running.value = int(self.running)
        dut.pending.value = int(self.pending)
        dut.tsu_valid.value = int(self.tsu_valid)

    def drive(self, inp):
        dut = self.dut
        self.clear_inputs()
        self.drive_levels()
        if inp.cmd is not None:
            if inp.cmd[0] == "queue":
                _, d, neighbor, length, asn_offset = inp.cmd
                dut.cmd_queue.value = 1
                dut.cmd_neighbor.value = neighbor
                dut.cmd_length.value = length
                dut.cmd_asn_offset.value = asn_offset
            else:
                d = inp.cmd[1]
                dut.cmd_free.value = 1
            dut.cmd_desc.value = d
        if inp.nbr is not None:
            dut.nbr_write.value = 1
            dut.nbr_index.value = inp.nbr[0]
            dut.nbr_key.value = inp.nbr[1]
            dut.nbr_valid.value = int(inp.nbr[2])
        if inp.seed is not None:
            dut.seed_write.value = 1
            dut.seed_value.value = inp.seed
        if inp.outcome is not None:
            o = inp.outcome
            dut.out_valid.value = 1
            dut.out_tsu.value = int(o.tsu)
            dut.out_desc.value = o.desc
            dut.out_shared.value = int(o.shared)
            dut.out_kind.value = o.kind
            dut.out_corr.value = o.corr & 0xFFF
        dut.ev_prefetch.value = int(inp.prefetch)
        dut.ev_slot_start.value = int(inp.slot_start)
        dut.ev_stopped.value = int(inp.stopped)
        dut.ev_time_lost.value = int(inp.time_lost)
        if inp.cell is not None:
            c = inp.cell
            dut.cell_valid.value = int(c.valid)
            dut.cell_slotframe.value = c.slotframe
            dut.cell_tx.value = int(c.tx)
            dut.cell_rx.value = int(c.rx)
            dut.cell_shared.value = int(c.shared)
            dut.cell_sync.value = int(c.sync)
            dut.cell_neighbor.value = c.neighbor
            dut.cell_channel.value = c.channel
            dut.cell_countdown.value = c.countdown_mask()
            dut.cell_sync_candidate.value = int(c.sync_candidate_bit())
        dut.dup_valid.value = 1
        dut.dup_key.value = inp.dup[0]
        dut.dup_dsn.value = inp.dup[1]
        if inp.record is not None:
            dut.rec_valid.value = 1
            dut.rec_index.value = inp.record[0]
            dut.rec_dsn.value = inp.record[1]

    def read_state(self):
        """The registered state of the unit as model objects."""
        dut = self.dut
        values = {name: int(getattr(dut, name).value) for name in (
            "desc_state", "desc_result", "desc_retries", "desc_corr", "desc_neighbor",
            "desc_length", "desc_asn_offset", "nbr_key_out", "nbr_valid_out", "nbr_record",
            "nbr_dsn", "nbr_be", "nbr_window")}
        descs = []
        for d in range(NUM_DESC):
            descs.append((field(values["desc_state"], d, 2), field(values["desc_result"], d, 2),
                          field(values["desc_retries"], d, 4),
                          signed12(field(values["desc_corr"], d, 12)),
                          field(values["desc_neighbor"], d, 4),
                          field(values["desc_length"], d, 7),
                          field(values["desc_asn_offset"], d, 7)))
        entries = []
        for q in range(QUEUES):
            if q < NUM_NBR:
                entries.append((field(values["nbr_key_out"], q, 16),
                                field(values["nbr_valid_out"], q, 1),
                                field(values["nbr_record"], q, 1), field(values["nbr_dsn"], q, 8),
                                field(values["nbr_be"], q, 4), field(values["nbr_window"], q, 7)))
            else:
                entries.append((field(values["nbr_be"], q, 4), field(values["nbr_window"], q, 7)))
        return descs, entries

    def expected_state(self):
        descs = []
        for desc in self.model.desc:
            # Fields read back from the last accepted QUEUE, also once FREE again
            descs.append((desc.state, desc.result, desc.retries, desc.corr, desc.neighbor,
                          desc.length, desc.asn_offset))
        entries = []
        for q, entry in enumerate(self.model.entry):
            if q < NUM_NBR:
                entries.append((entry.key, int(entry.valid), int(entry.record), entry.dsn,
                                entry.be, entry.window))
            else:
                entries.append((entry.be, entry.window))
        return descs, entries

    def fail(self, message):
        raise AssertionError(f"cycle {self.now}: {message}")

    def check_state(self):
        dut = self.dut
        got_descs, got_entries = self.read_state()
        want_descs, want_entries = self.expected_state()
        for d in range(NUM_DESC):
            got, want = got_descs[d], want_descs[d]
            # The RECORD fields of a descriptor never queued are not compared
            if got != want:
                self.fail(f"descriptor {d}: got {got}, expected {want}")
        for q in range(QUEUES):
            got, want = got_entries[q], want_entries[q]
            if q < NUM_NBR and not want[2]:
                got, want = got[:3] + got[4:], want[:3] + want[4:]
            if got != want:
                self.fail(f"neighbor entry {q}: got {got}, expected {want}")
        lfsr = int(dut.lfsr_state.value)
        if lfsr != self.model.lfsr:
            self.fail(f"LFSR {lfsr:#06x}, expected {self.model.lfsr:#06x}")
        plan_valid = int(dut.plan_valid.value)
        if plan_valid != int(self.model.plan_valid):
            self.fail(f"plan_valid {plan_valid}, expected {int(self.model.plan_valid)}")
        if plan_valid:
            plan = self.model.plan
            got = (int(dut.plan_cell.value), int(dut.plan_frame.value), int(dut.plan_tsu.value),
                   int(dut.plan_desc.value))
            want = (plan.cell, int(plan.frame), int(plan.tsu), plan.desc)
            if got != want:
                self.fail(f"plan {got}, expected {want}")

    def check_outputs(self, exp):
        dut = self.dut
        got = Expected(ready=int(dut.offer_ready.value),
                       window_zero=int(dut.offer_window_zero.value),
                       tsu_eligible=int(dut.offer_tsu_eligible.value),
                       refused=int(dut.desc_refused.value), tx_done=int(dut.tx_done.value),
                       tsu_abort=int(dut.tsu_abort.value), dup_known=int(dut.dup_known.value),
                       dup_index=int(dut.dup_index.value),
                       dup_duplicate=int(dut.dup_duplicate.value))
        if not got.dup_known:
            got.dup_index = exp.dup_index
        if got != exp:
            self.fail(f"outputs {got}, expected {exp}")
        return got

    async def cycle(self, **kwargs):
        """Run one cycle with the given inputs; returns the unit's outputs of that cycle."""
        inp = Inputs(running=self.running, pending=self.pending, tsu_valid=self.tsu_valid,
                     **kwargs)
        self.drive(inp)
        await ReadOnly()
        self.check_state()
        exp = self.model.step(self.cfg, inp)
        got = self.check_outputs(exp)
        self.now += 1
        self.last = got
        await RisingEdge(self.dut.clk)
        return got

    async def idle(self, count):
        for _ in range(count):
            await self.cycle()

    # Helpers for directed tests

    async def queue(self, d, neighbor, length=20, asn_offset=0):
        got = await self.cycle(cmd=("queue", d, neighbor, length, asn_offset))
        assert not got.refused, f"QUEUE of {d} refused"

    async def prefetch(self, cell, **kwargs):
        """A prefetch cycle; returns the plan presented in the next cycle."""
        await self.cycle(prefetch=True, cell=cell, **kwargs)
        await self.cycle()
        plan = self.model.plan
        return plan

    # The state below is the model's, which check_state has found equal to
    # the unit's at the start of every cycle.

    def desc(self, d):
        return self.model.desc[d]

    def state(self, d):
        return self.model.desc[d].state

    def window(self, q):
        return self.model.entry[q].window

    def be(self, q):
        return self.model.entry[q].be

    async def lock(self, d, neighbor):
        """Lock descriptor d on a dedicated cell to its neighbor."""
        plan = await self.prefetch(Cell(tx=True, neighbor=neighbor))
        assert plan.frame and plan.desc == d, (plan, d)

    async def raise_window(self, d, neighbor, minimum):
        """Fail descriptor d with shared outcomes until its queue's window reaches minimum."""
        q = queue_of(neighbor)
        while self.window(q) < minimum:
            await self.lock(d, neighbor)
            await self.cycle(outcome=Outcome(d, NO_ACK, shared=True))


async def setup(dut, seed=1, running=True):
    bench = Bench(dut, seed)
    await bench.start()
    bench.running = running
    return bench


def lfsr_draws(count, state=LFSR_RESET):
    """States after each of count steps from state."""
    states = []
    for _ in range(count):
        state = lfsr_step(state)
        states.append(state)
    return states


def key_fields(desc):
    return (desc.state, desc.result, desc.retries, desc.corr)


@cocotb.test()
async def test_reset_state(dut):
    """Reset values, and a TSU offer and a QUEUE in the first cycle after reset."""
    bench = Bench(dut)
    await bench.start()
    dut._log.info("checking the reset values and the first cycle after reset")
    bench.tsu_valid = True
    got = await bench.cycle(cmd=("queue", 2, 3, 30, 0))
    assert not got.refused
    assert got.ready == 0 and got.window_zero == 0x1FF and not got.tsu_eligible
    got = await bench.cycle()
    assert got.tsu_abort == 1, "an offer in the first cycle after reset is refused while stopped"
    assert got.ready == 1 << 3
    assert bench.state(2) == QUEUED
    for q in range(QUEUES):
        assert bench.be(q) == 1 and bench.window(q) == 0
    # The offer drew once, which gives the specification's example state
    assert bench.model.lfsr == 0xE270, hex(bench.model.lfsr)
    got = await bench.cycle()
    assert got.tsu_abort == 0
    dut._log.info("reset state checked")


@cocotb.test()
async def test_queue_commands(dut):
    """QUEUE field checks, FREE in every state and the read-back fields."""
    bench = await setup(dut)
    cases = [
        ((0, 1, 0, 0), True), ((0, 1, 126, 0), True), ((0, 8, 20, 0), True),
        ((0, 14, 20, 0), True), ((0, 1, 20, 16), True), ((0, 1, 4, 1), True),
        ((0, 1, 20, 15), False), ((0, 1, 125, 120), False), ((0, 1, 1, 0), False),
        ((0, 7, 5, 0), False), ((0, 1, 20, 1), True), ((0, 1, 20, 2), True),
        ((0, 1, 20, 3), False), ((0, 1, 8, 3), False), ((0, 1, 7, 3), True),
    ]
    for (d, neighbor, length, asn), refused in cases:
        dut._log.info(f"QUEUE neighbor {neighbor} length {length} asn offset {asn}")
        got = await bench.cycle(cmd=("queue", d, neighbor, length, asn))
        assert got.refused == int(refused)
        if not refused:
            assert bench.state(d) == QUEUED
            got = await bench.cycle(cmd=("free", d))
            assert not got.refused
            assert bench.state(d) == FREE
    dut._log.info("QUEUE of a QUEUED descriptor, FREE of a FREE one")
    await bench.queue(1, 15, 125, 120)
    got = await bench.cycle(cmd=("queue", 1, 15, 20, 0))
    assert got.refused
    got = await bench.cycle(cmd=("free", 3))
    assert not got.refused
    desc = bench.desc(1)
    assert (desc.neighbor, desc.length, desc.asn_offset) == (15, 125, 120)
    dut._log.info("FREE of LOCKED is refused, FREE of DONE is accepted")
    await bench.prefetch(Cell(tx=True, neighbor=15))
    assert bench.state(1) == LOCKED
    got = await bench.cycle(cmd=("free", 1))
    assert got.refused
    got = await bench.cycle(outcome=Outcome(1, SENT))
    assert got.tx_done == 0b10
    assert bench.state(1) == DONE
    got = await bench.cycle(cmd=("free", 1))
    assert not got.refused
    assert bench.state(1) == FREE
    await bench.idle(2)


@cocotb.test()
async def test_queue_order(dut):
    """Frames to one neighbor go in QUEUE order, and a LOCKED head hides its queue."""
    bench = await setup(dut)
    await bench.queue(2, 1)
    await bench.queue(0, 1)
    await bench.queue(3, 1)
    await bench.queue(1, 4)
    cell = Cell(tx=True, neighbor=1)
    order = []
    for _ in range(3):
        plan = await bench.prefetch(cell)
        assert plan.frame and not plan.tsu
        order.append(plan.desc)
        dut._log.info(f"locked descriptor {plan.desc}")
        # The prefetch of the next slot comes before the outcome
        got = await bench.cycle()
        assert not got.ready & (1 << 1)
        plan = await bench.prefetch(cell)
        assert not plan.frame, "a LOCKED head must hide the rest of its queue"
        # NOT_SENT and NO_ACK keep the queue place
        await bench.cycle(outcome=Outcome(order[-1], NOT_SENT))
        plan = await bench.prefetch(cell)
        assert plan.desc == order[-1]
        await bench.cycle(outcome=Outcome(order[-1], NO_ACK))
        plan = await bench.prefetch(cell)
        assert plan.desc == order[-1]
        await bench.cycle(outcome=Outcome(order[-1], ACK_OK, corr=-5))
        await bench.cycle(cmd=("free", order[-1]))
    assert order == [2, 0, 3], order
    plan = await bench.prefetch(cell)
    assert not plan.frame
    plan = await bench.prefetch(Cell(tx=True, neighbor=4))
    assert plan.frame and plan.desc == 1
    await bench.idle(2)


@cocotb.test()
async def test_oldest_eligible_head(dut):
    """A link to any neighbor takes the oldest eligible head over all queues."""
    bench = await setup(dut)
    await bench.queue(3, 5)
    await bench.queue(1, 15)
    await bench.queue(0, 2)
    await bench.queue(2, 5)
    cell = Cell(tx=True, neighbor=15)
    plan = await bench.prefetch(cell)
    assert plan.desc == 3
    plan = await bench.prefetch(cell)
    assert plan.desc == 1, "queue 5 is hidden by its LOCKED head"
    plan = await bench.prefetch(cell)
    assert plan.desc == 0
    plan = await bench.prefetch(cell)
    assert not plan.frame
    await bench.cycle(outcome=Outcome(3, SENT))
    plan = await bench.prefetch(Cell(tx=True, rx=True, neighbor=6))
    assert not plan.frame
    chosen = Cell(tx=True, neighbor=5, channel=9, slotframe=1)
    plan = await bench.prefetch(chosen)
    assert plan.frame and plan.desc == 2 and plan.cell == chosen.bits()
    dut._log.info("a shared link takes only heads whose window is 0")
    await bench.cycle(outcome=Outcome(2, NO_ACK, shared=True))
    await bench.cycle(outcome=Outcome(1, NO_ACK, shared=True))
    windows = (bench.window(5), bench.window(8))
    plan = await bench.prefetch(Cell(tx=True, shared=True, neighbor=15))
    if windows == (0, 0):
        assert plan.desc == 1
    elif windows[1] == 0:
        assert plan.desc == 1
    elif windows[0] == 0:
        assert plan.desc == 2
    else:
        assert not plan.frame
    await bench.idle(2)


@cocotb.test()
async def test_retries_and_results(dut):
    """Retry counting, NO_ACK and CCA_FAIL after MAX_RETRIES, and saturation at 15."""
    bench = await setup(dut)
    cell = Cell(tx=True, neighbor=0)
    for kind, result in ((NO_ACK, R_NO_ACK), (CCA_BUSY, R_CCA_FAIL)):
        await bench.queue(0, 0)
        for attempt in range(4):
            plan = await bench.prefetch(cell)
            assert plan.desc == 0
            got = await bench.cycle(outcome=Outcome(0, kind))
            desc = bench.desc(0)
            dut._log.info(f"attempt {attempt}: {STATE_NAMES[desc.state]} retries {desc.retries}")
            if attempt < 3:
                assert desc.state == QUEUED and desc.retries == attempt + 1 and not got.tx_done
            else:
                assert key_fields(desc) == (DONE, result, 4, 0) and got.tx_done == 1
        await bench.cycle(cmd=("free", 0))
    dut._log.info("MAX_RETRIES 15 saturates RETRIES")
    bench.cfg.max_retries = 15
    await bench.queue(0, 0)
    for attempt in range(16):
        await bench.prefetch(cell)
        await bench.cycle(outcome=Outcome(0, NO_ACK))
    assert key_fields(bench.desc(0)) == (DONE, R_NO_ACK, 15, 0)
    dut._log.info("MAX_RETRIES 0 gives one attempt")
    await bench.cycle(cmd=("free", 0))
    bench.cfg.max_retries = 0
    await bench.queue(0, 0)
    await bench.prefetch(cell)
    await bench.cycle(outcome=Outcome(0, CCA_BUSY))
    assert key_fields(bench.desc(0)) == (DONE, R_CCA_FAIL, 1, 0)
    dut._log.info("ACK_OK keeps RETRIES and takes the correction, QUEUE clears them")
    await bench.cycle(cmd=("free", 0))
    bench.cfg.max_retries = 3
    await bench.queue(0, 0)
    await bench.prefetch(cell)
    await bench.cycle(outcome=Outcome(0, CCA_BUSY))
    await bench.prefetch(cell)
    got = await bench.cycle(outcome=Outcome(0, ACK_OK, corr=-2048))
    assert got.tx_done == 1
    assert key_fields(bench.desc(0)) == (DONE, OK, 1, -2048)
    await bench.cycle(cmd=("free", 0))
    await bench.queue(0, 0)
    assert key_fields(bench.desc(0)) == (QUEUED, OK, 0, 0)
    dut._log.info("SENT takes no correction")
    await bench.prefetch(cell)
    await bench.cycle(outcome=Outcome(0, SENT, corr=77))
    assert key_fields(bench.desc(0)) == (DONE, OK, 0, 0)
    await bench.idle(2)


@cocotb.test()
async def test_shared_backoff(dut):
    """BE and window after failures on shared cells, with the LFSR draws of the spec."""
    bench = await setup(dut)
    bench.cfg.min_be = 2
    bench.cfg.max_be = 4
    bench.cfg.max_retries = 10
    await bench.cycle(nbr=(3, 0x1234, 1))
    assert bench.be(3) == 2
    await bench.queue(1, 3)
    states = iter(lfsr_draws(20))
    be = 2
    cell = Cell(tx=True, shared=True, neighbor=3)
    for attempt in range(3):
        # Wait out the window with shared cells to the same neighbor
        while bench.window(3):
            window = bench.window(3)
            plan = await bench.prefetch(cell)
            assert not plan.frame and bench.window(3) == window - 1
        plan = await bench.prefetch(cell)
        assert plan.desc == 1
        await bench.cycle(outcome=Outcome(1, NO_ACK, shared=True))
        be = min(be + 1, 4)
        draw = next(states) & ((1 << be) - 1)
        dut._log.info(f"failure {attempt}: BE {bench.be(3)} window {bench.window(3)}")
        assert bench.be(3) == be and bench.window(3) == draw
    dut._log.info("a dedicated cell leaves the backoff alone")
    window = bench.window(3)
    await bench.lock(1, 3)
    await bench.cycle(outcome=Outcome(1, NO_ACK, shared=False))
    assert bench.be(3) == 4 and bench.window(3) == window
    dut._log.info("ACK_OK on a dedicated cell returns BE to MIN_BE and the window to 0")
    await bench.lock(1, 3)
    await bench.cycle(outcome=Outcome(1, ACK_OK, shared=False))
    assert bench.be(3) == 2 and bench.window(3) == 0
    dut._log.info("exponents above 7 act as 7")
    bench.cfg.min_be = 9
    bench.cfg.max_be = 12
    await bench.cycle(nbr=(3, 0x1234, 1))
    assert bench.be(3) == 7
    await bench.queue(2, 3)
    await bench.prefetch(cell)
    await bench.cycle(outcome=Outcome(2, CCA_BUSY, shared=True))
    assert bench.be(3) == 7 and bench.window(3) == next(states) & 0x7F
    dut._log.info("MAX_BE below BE caps the exponent")
    bench.cfg.min_be = 1
    bench.cfg.max_be = 3
    await bench.lock(2, 3)
    await bench.cycle(outcome=Outcome(2, CCA_BUSY, shared=True))
    assert bench.be(3) == 3 and bench.window(3) == next(states) & 0x7
    await bench.idle(2)


@cocotb.test()
async def test_countdown(dut):
    """Shared TX cells count down the windows of the queues they serve."""
    bench = await setup(dut)
    bench.cfg.max_retries = 15
    # A dedicated link to any neighbor locks the oldest head, so queue 15 goes first
    for d, neighbor in ((2, 15), (0, 1), (1, 2)):
        await bench.queue(d, neighbor)
        await bench.raise_window(d, neighbor, 3)
    before = [bench.window(q) for q in range(QUEUES)]
    dut._log.info(f"windows {before}")
    plan = await bench.prefetch(Cell(tx=True, shared=False, neighbor=15))
    assert plan.desc == 2
    assert [bench.window(q) for q in range(QUEUES)] == before, "dedicated cells do not count"
    await bench.cycle(outcome=Outcome(2, NOT_SENT))
    await bench.prefetch(Cell(tx=False, rx=True, shared=True, neighbor=15))
    assert [bench.window(q) for q in range(QUEUES)] == before, "only TX cells count"
    plan = await bench.prefetch(Cell(tx=True, rx=True, shared=True, neighbor=2))
    assert not plan.frame
    after = [bench.window(q) for q in range(QUEUES)]
    assert after[2] == before[2] - 1 and after[1] == before[1] and after[8] == before[8]
    await bench.prefetch(Cell(tx=True, shared=True, neighbor=15))
    final = [bench.window(q) for q in range(QUEUES)]
    assert final[1] == before[1] - 1 and final[2] == before[2] - 2 and final[8] == before[8] - 1
    assert final[0] == 0 and final[3] == 0
    dut._log.info("a queue whose only frame is LOCKED does not count, a second QUEUED one does")
    await bench.lock(0, 1)
    window = bench.window(1)
    await bench.prefetch(Cell(tx=True, shared=True, neighbor=1))
    assert bench.window(1) == window
    await bench.queue(3, 1)
    await bench.prefetch(Cell(tx=True, shared=True, neighbor=1))
    assert bench.window(1) == window - 1
    await bench.cycle(outcome=Outcome(0, NOT_SENT))
    await bench.idle(2)


@cocotb.test()
async def test_countdown_candidates(dut):
    """The countdown follows every shared TX candidate, not the chosen cell."""
    bench = await setup(dut, seed=3)
    bench.cfg.max_retries = 15
    await bench.queue(0, 15)
    await bench.queue(1, 1)
    await bench.raise_window(0, 15, 3)
    await bench.raise_window(1, 1, 4)
    before = [bench.window(q) for q in range(QUEUES)]
    dut._log.info(f"windows {before}")

    dut._log.info("an RX cell is chosen while a shared TX link to 15 is a candidate")
    plan = await bench.prefetch(Cell(rx=True, countdown=0x1FF))
    assert not plan.frame
    after = [bench.window(q) for q in range(QUEUES)]
    assert after[8] == before[8] - 1 and after[1] == before[1] - 1, (before, after)
    assert after[0] == 0 and after[2:8] == before[2:8]

    dut._log.info("no candidate, no countdown")
    await bench.prefetch(Cell(valid=False, countdown=0))
    assert [bench.window(q) for q in range(QUEUES)] == after

    dut._log.info("two candidates serving one queue count it down once")
    plan = await bench.prefetch(Cell(tx=True, shared=True, neighbor=1, countdown=0x1FF))
    final = [bench.window(q) for q in range(QUEUES)]
    assert final[1] == after[1] - 1 and final[8] == after[8] - 1, (after, final)

    dut._log.info("a dedicated TX cell that locks the head still counts its queue down")
    await bench.queue(2, 1)
    window = bench.window(1)
    plan = await bench.prefetch(Cell(tx=True, neighbor=1, countdown=1 << 1))
    assert plan.frame and plan.desc == 1 and bench.state(1) == LOCKED
    assert window > 1 and bench.window(1) == window - 1
    dut._log.info("a queue whose only descriptor is LOCKED does not count")
    await bench.cycle(cmd=("free", 2))
    window = bench.window(1)
    await bench.prefetch(Cell(rx=True, countdown=1 << 1))
    assert bench.window(1) == window
    await bench.cycle(outcome=Outcome(1, NOT_SENT))
    await bench.idle(2)


@cocotb.test()
async def test_requests_that_meet(dut):
    """The same-cycle rules of the specification's "Requests that meet"."""
    bench = await setup(dut)
    bench.cfg.max_retries = 15
    cell = Cell(tx=True, neighbor=0)
    dut._log.info("QUEUE in P is not seen by P")
    plan = await bench.prefetch(cell, cmd=("queue", 0, 0, 10, 0))
    assert not plan.frame and bench.state(0) == QUEUED
    plan = await bench.prefetch(cell)
    assert plan.desc == 0 and bench.state(0) == LOCKED
    dut._log.info("outcome of a descriptor in P: P sees it LOCKED")
    await bench.queue(1, 0)
    plan = await bench.prefetch(cell, outcome=Outcome(0, NO_ACK))
    assert not plan.frame and bench.state(0) == QUEUED
    dut._log.info("FREE of the descriptor that P locks is refused")
    got = await bench.cycle(prefetch=True, cell=cell, cmd=("free", 0))
    assert got.refused
    await bench.cycle()
    assert bench.state(0) == LOCKED
    dut._log.info("FREE of another descriptor in P is applied")
    await bench.cycle(outcome=Outcome(0, SENT))
    await bench.cycle(cmd=("free", 0))
    await bench.queue(2, 3)
    got = await bench.cycle(prefetch=True, cell=cell, cmd=("free", 2))
    assert not got.refused
    await bench.cycle()
    assert bench.state(2) == FREE and bench.state(1) == LOCKED
    dut._log.info("QUEUE or FREE meeting an outcome of the same descriptor is refused")
    got = await bench.cycle(outcome=Outcome(1, NO_ACK), cmd=("free", 1))
    assert got.refused and bench.state(1) == QUEUED
    await bench.prefetch(cell)
    got = await bench.cycle(outcome=Outcome(1, SENT), cmd=("queue", 1, 0, 9, 0))
    assert got.refused and bench.state(1) == DONE
    await bench.cycle(cmd=("free", 1))

    dut._log.info("neighbor write in P: P decides on the old window, then the write wins")
    shared = Cell(tx=True, shared=True, neighbor=4)
    await bench.queue(3, 4)
    await bench.raise_window(3, 4, 2)
    plan = await bench.prefetch(shared, nbr=(4, 0x44, 1))
    assert not plan.frame and bench.window(4) == 0 and bench.be(4) == 1
    dut._log.info("neighbor write before P: P uses the new entry")
    await bench.raise_window(3, 4, 1)
    await bench.cycle(nbr=(4, 0x44, 1))
    plan = await bench.prefetch(shared)
    assert plan.desc == 3
    await bench.cycle(outcome=Outcome(3, NOT_SENT))

    dut._log.info("write, outcome and countdown on one entry: the write wins, the LFSR steps")
    await bench.raise_window(3, 4, 1)
    await bench.lock(3, 4)
    await bench.queue(2, 4)
    lfsr = bench.model.lfsr
    await bench.cycle(prefetch=True, cell=shared, nbr=(4, 0x45, 1),
                      outcome=Outcome(3, NO_ACK, shared=True))
    assert bench.window(4) == 0 and bench.be(4) == 1
    assert bench.model.lfsr == lfsr_step(lfsr)
    await bench.cycle()

    dut._log.info("outcome and countdown on one entry: the outcome wins")
    await bench.raise_window(3, 4, 1)
    await bench.lock(3, 4)
    be = min(bench.be(4) + 1, 7)
    draw = lfsr_step(bench.model.lfsr) & ((1 << be) - 1)
    await bench.cycle(prefetch=True, cell=shared, outcome=Outcome(3, NO_ACK, shared=True))
    assert bench.be(4) == be and bench.window(4) == draw
    await bench.cycle()

    dut._log.info("outcome draw and TSU offer in one cycle: the outcome steps first")
    await bench.lock(3, 4)
    first, second = lfsr_draws(2, bench.model.lfsr)
    be = min(bench.be(4) + 1, 7)
    bench.cfg.sync_be = 7
    bench.tsu_valid = True
    await bench.cycle(outcome=Outcome(3, NO_ACK, shared=True))
    assert bench.window(4) == first & ((1 << be) - 1)
    assert bench.model.tsu_window == second & 0x7F
    got = await bench.cycle()
    assert got.tsu_eligible == int((second & 0x7F) == 0)
    # The next draw shows that the LFSR took both steps
    await bench.lock(3, 4)
    await bench.cycle(outcome=Outcome(3, NO_ACK, shared=True))
    assert bench.window(4) == lfsr_step(second) & ((1 << bench.be(4)) - 1)
    bench.tsu_valid = False

    dut._log.info("record write and neighbor write of one entry: the write wins")
    await bench.cycle(nbr=(6, 0x66, 1), record=(6, 17))
    assert not bench.model.entry[6].record
    await bench.cycle(record=(6, 17))
    got = await bench.cycle(dup=(0x66, 17))
    assert got.dup_known and got.dup_index == 6 and got.dup_duplicate
    dut._log.info("duplicate test and neighbor write in one cycle: the old entry answers")
    got = await bench.cycle(dup=(0x66, 17), nbr=(6, 0x66, 1))
    assert got.dup_duplicate
    got = await bench.cycle(dup=(0x66, 17))
    assert got.dup_known and not got.dup_duplicate
    await bench.idle(2)


@cocotb.test()
async def test_duplicate_test(dut):
    """Known sender by key, lowest index, DSN equality and the wrap from 255 to 0."""
    bench = await setup(dut)
    got = await bench.cycle(dup=(0x1111, 0))
    assert not got.dup_known
    await bench.cycle(nbr=(5, 0x1111, 1))
    await bench.cycle(nbr=(2, 0x1111, 0))
    got = await bench.cycle(dup=(0x1111, 0))
    assert got.dup_known and got.dup_index == 5 and not got.dup_duplicate
    await bench.cycle(nbr=(2, 0x1111, 1))
    got = await bench.cycle(dup=(0x1111, 0))
    assert got.dup_index == 2, "the lowest index wins a tie"
    await bench.cycle(record=(2, 255))
    got = await bench.cycle(dup=(0x1111, 255))
    assert got.dup_duplicate
    got = await bench.cycle(dup=(0x1111, 0))
    assert not got.dup_duplicate, "DSN 0 after 255 is new"
    await bench.cycle(record=(2, 0))
    got = await bench.cycle(dup=(0x1111, 0))
    assert got.dup_duplicate
    got = await bench.cycle(dup=(0x1112, 0))
    assert not got.dup_known
    dut._log.info("a write clears the record, so the same DSN is new again")
    await bench.cycle(nbr=(2, 0x1111, 1))
    got = await bench.cycle(dup=(0x1111, 0))
    assert got.dup_known and not got.dup_duplicate
    await bench.idle(2)


@cocotb.test()
async def test_tsu_frames(dut):
    """TSU offer, window, grant, hold count and every refusal."""
    bench = await setup(dut, running=False)
    sync = Cell(tx=True, sync=True, neighbor=15)
    plain = Cell(tx=True, neighbor=1)

    dut._log.info("an offer while stopped or pending is refused in the next cycle")
    for pending in (False, True):
        bench.pending = pending
        bench.tsu_valid = True
        got = await bench.cycle()
        assert not got.tsu_abort
        got = await bench.cycle()
        assert got.tsu_abort
        bench.tsu_valid = False
        got = await bench.cycle()
        assert not got.tsu_abort
    bench.pending = False
    bench.running = True

    dut._log.info("granted in the (w + 1)th SYNC TX cell, hold counts every slot")
    bench.cfg.sync_be = 3
    bench.tsu_valid = True
    await bench.cycle()
    window = bench.model.tsu_window
    assert window == lfsr_draws(3)[2] & 7, "the third draw since reset"
    slots = 0
    while True:
        plan = await bench.prefetch(plain)
        slots += 1
        assert not plan.tsu
        plan = await bench.prefetch(sync)
        slots += 1
        if plan.tsu:
            break
    dut._log.info(f"window {window}, granted at slot {slots}")
    assert slots == 2 * (window + 1), (slots, window)
    assert plan.frame and plan.cell == sync.bits()
    await bench.cycle(slot_start=True)
    got = await bench.cycle(outcome=Outcome(tsu=True, kind=SENT))
    assert not got.tsu_abort
    bench.tsu_valid = False
    await bench.cycle()

    dut._log.info("a TSU frame with window 0 goes ahead of a host frame of the link")
    bench.cfg.sync_be = 0
    await bench.queue(0, 15)
    bench.tsu_valid = True
    await bench.cycle()
    plan = await bench.prefetch(Cell(tx=True, sync=True, neighbor=15))
    assert plan.tsu and bench.state(0) == QUEUED
    await bench.cycle(slot_start=True)
    await bench.cycle(outcome=Outcome(tsu=True, kind=CCA_BUSY))
    bench.tsu_valid = False
    await bench.cycle(cmd=("free", 0))

    dut._log.info("SYNC_HOLD_MAX slots without a grant refuse the frame")
    bench.cfg.sync_hold_max = 5
    bench.tsu_valid = True
    await bench.cycle()
    for _ in range(5):
        assert not bench.last.tsu_abort
        await bench.prefetch(plain)
    assert bench.last.tsu_abort, "refused in the cycle after the fifth prefetch"
    bench.tsu_valid = False
    await bench.cycle()
    bench.cfg.sync_hold_max = 64

    dut._log.info("an offer in P is not part of P")
    bench.tsu_valid = True
    plan = await bench.prefetch(sync)
    assert not plan.tsu
    plan = await bench.prefetch(sync)
    assert plan.tsu

    dut._log.info("a granted frame belongs to the sequencer, which refuses it if it is not sent")
    await bench.cycle(slot_start=True)
    got = await bench.cycle(outcome=Outcome(tsu=True, kind=NOT_SENT))
    assert not got.tsu_abort
    got = await bench.cycle()
    assert not got.tsu_abort and not got.tsu_eligible
    bench.tsu_valid = False
    await bench.cycle()

    dut._log.info("a stop while the frame waits refuses it")
    bench.tsu_valid = True
    await bench.cycle()
    await bench.cycle(stopped=True)
    bench.running = False
    got = await bench.cycle()
    assert got.tsu_abort
    bench.tsu_valid = False
    await bench.cycle()

    dut._log.info("a stop after the grant leaves the refusal to the sequencer")
    bench.running = True
    bench.tsu_valid = True
    await bench.cycle()
    plan = await bench.prefetch(sync)
    assert plan.tsu
    await bench.cycle(stopped=True)
    bench.running = False
    got = await bench.cycle()
    assert not got.tsu_abort
    bench.tsu_valid = False
    await bench.idle(3)


@cocotb.test()
async def test_lfsr_seed(dut):
    """LFSR_SEED loads the LFSR, 0 loads 0xACE1, and the draws of its cycle step from the seed."""
    bench = await setup(dut, seed=5)
    # check_state compares the unit's LFSR with the model's in every cycle
    dut._log.info("a seed write, then a seed of 0")
    await bench.cycle(seed=0x1234)
    assert bench.model.lfsr == 0x1234
    await bench.cycle(seed=0)
    assert bench.model.lfsr == LFSR_RESET
    await bench.cycle()

    dut._log.info("a seed write meets an outcome draw")
    bench.cfg.max_retries = 15
    await bench.queue(0, 3)
    await bench.lock(0, 3)
    be = min(bench.be(3) + 1, 7)
    await bench.cycle(outcome=Outcome(0, NO_ACK, shared=True), seed=0xBEEF)
    first = lfsr_step(0xBEEF)
    assert bench.window(3) == first & ((1 << be) - 1) and bench.model.lfsr == first

    dut._log.info("a seed write meets an outcome draw and a TSU offer")
    await bench.lock(0, 3)
    be = min(bench.be(3) + 1, 7)
    bench.cfg.sync_be = 7
    bench.tsu_valid = True
    await bench.cycle(outcome=Outcome(0, NO_ACK, shared=True), seed=0x0001)
    first, second = lfsr_draws(2, 0x0001)
    assert bench.window(3) == first & ((1 << be) - 1)
    assert bench.model.tsu_window == second & 0x7F and bench.model.lfsr == second
    bench.tsu_valid = False
    await bench.idle(2)


@cocotb.test()
async def test_tsu_window_candidates(dut):
    """The TSU window counts slots with a SYNC TX candidate, and a grant needs a SYNC TX cell."""
    bench = await setup(dut, seed=4)
    bench.cfg.sync_be = 3
    while True:
        bench.tsu_valid = True
        await bench.cycle()
        if bench.model.tsu_window >= 2:
            break
        bench.tsu_valid = False
        await bench.cycle()
    window = bench.model.tsu_window
    dut._log.info(f"window {window}")

    dut._log.info("a slot without a SYNC TX candidate keeps the window")
    plan = await bench.prefetch(Cell(rx=True))
    assert not plan.tsu and bench.model.tsu_window == window

    dut._log.info("an RX cell is chosen while a SYNC TX link is a candidate")
    for left in range(window - 1, -1, -1):
        plan = await bench.prefetch(Cell(rx=True, sync_candidate=True))
        assert not plan.tsu and bench.model.tsu_window == left
    got = await bench.cycle()
    assert got.tsu_eligible

    dut._log.info("window 0 and another TX cell chosen: no grant, the window stays 0")
    plan = await bench.prefetch(Cell(tx=True, neighbor=1, sync_candidate=True))
    assert not plan.tsu and bench.model.tsu_window == 0
    plan = await bench.prefetch(Cell(tx=True, sync=True, neighbor=15))
    assert plan.frame and plan.tsu
    await bench.cycle(slot_start=True)
    await bench.cycle(outcome=Outcome(tsu=True, kind=SENT))
    bench.tsu_valid = False
    await bench.idle(2)


class Driver:
    """Random host, scheduler, sequencer, TSU and RX traffic around the unit."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng
        self.owed = []
        self.slot_phase = 0
        self.tsu_quiet = 0
        self.keys = [0x10, 0x11, 0x12, 0x2222]

    def random_cell(self):
        """The chosen cell, and the countdown of it and of other candidates."""
        rng = self.rng
        cell = Cell(valid=rng.random() < 0.9, tx=rng.random() < 0.7, rx=rng.random() < 0.5,
                    shared=rng.random() < 0.5, sync=rng.random() < 0.3,
                    neighbor=rng.choice((0, 1, 2, 15, 15)), channel=rng.randrange(16),
                    slotframe=rng.randrange(2))
        others = 0
        if cell.valid and rng.random() < 0.4:
            others = rng.choice((0x1FF, 1 << rng.randrange(QUEUES), rng.getrandbits(QUEUES)))
        cell.countdown = Cell.countdown_mask(cell) | others
        cell.sync_candidate = cell.sync_candidate_bit() or (cell.valid and rng.random() < 0.2)
        return cell

    def random_cmd(self):
        """Mostly commands that are accepted: QUEUE of a FREE and FREE of a DONE descriptor."""
        rng = self.rng
        model = self.bench.model
        d = rng.randrange(NUM_DESC)
        done = [i for i in range(NUM_DESC) if model.desc[i].state == DONE]
        free = [i for i in range(NUM_DESC) if model.desc[i].state == FREE]
        if rng.random() < 0.35:
            if done and rng.random() < 0.7:
                d = rng.choice(done)
            return ("free", d)
        if free and rng.random() < 0.8:
            d = rng.choice(free)
        length = rng.randrange(1, 126) if rng.random() < 0.9 else rng.randrange(128)
        neighbor = rng.choice((0, 1, 2, 15)) if rng.random() < 0.9 else rng.randrange(16)
        asn = 0
        if rng.random() < 0.2:
            asn = rng.randrange(max(length - 4, 1)) if rng.random() < 0.7 else rng.randrange(128)
        return ("queue", d, neighbor, length, asn)

    async def cycle(self):
        bench = self.bench
        rng = self.rng
        kwargs = {}
        if rng.random() < 0.2:
            kwargs["cmd"] = self.random_cmd()
        if rng.random() < 0.02:
            kwargs["nbr"] = (rng.randrange(NUM_NBR), rng.choice(self.keys), rng.random() < 0.8)
        if rng.random() < 0.04:
            kwargs["record"] = (rng.randrange(NUM_NBR), rng.randrange(4))
        if rng.random() < 0.01:
            kwargs["seed"] = rng.choice((0, rng.getrandbits(16)))
        kwargs["dup"] = (rng.choice(self.keys), rng.randrange(4))

        # Slot clock: run, stop and restart; a prefetch every 16 cycles
        self.slot_phase = (self.slot_phase + 1) % 16
        live = bench.running or bench.pending
        stop = live and rng.random() < 0.01
        if stop:
            kwargs["stopped"] = True
            kwargs["time_lost"] = rng.random() < 0.5
        elif live and self.slot_phase == 0:
            kwargs["prefetch"] = True
            kwargs["cell"] = self.random_cell()
        elif bench.running and self.slot_phase == 6:
            kwargs["slot_start"] = True

        # Outcomes, one per cycle, some time after their plan
        due = [item for item in self.owed if item[0] <= bench.now]
        if due and rng.random() < 0.7:
            item = rng.choice(due)
            self.owed.remove(item)
            _, tsu, desc, shared = item
            if tsu:
                kind = rng.choice((SENT, CCA_BUSY, NOT_SENT))
            else:
                kind = rng.choice((NOT_SENT, SENT, ACK_OK, NO_ACK, NO_ACK, CCA_BUSY))
            kwargs["outcome"] = Outcome(desc=desc, kind=kind, shared=shared,
                                        corr=rng.randrange(-2048, 2048), tsu=tsu)
            # The sequencer ends or refuses a granted TSU frame
            if tsu:
                bench.tsu_valid = False
                self.tsu_quiet = rng.randrange(1, 30)

        # TSU: offer when quiet, lower valid after a refusal
        if not bench.tsu_valid:
            if self.tsu_quiet:
                self.tsu_quiet -= 1
            elif rng.random() < 0.1:
                bench.tsu_valid = True

        got = await bench.cycle(**kwargs)
        model = bench.model
        if kwargs.get("prefetch") and model.plan.frame:
            cell = kwargs["cell"]
            self.owed.append((bench.now + rng.randrange(1, 40), model.plan.tsu,
                              model.plan.desc, cell.shared))
        if got.tsu_abort:
            bench.tsu_valid = False
            self.tsu_quiet = rng.randrange(1, 30)
        if stop:
            bench.running = False
            bench.pending = False
        elif not live and rng.random() < 0.01:
            bench.pending = True
        elif bench.pending and self.slot_phase == 6:
            bench.pending = False
            bench.running = True
        if rng.random() < 0.002:
            cfg = bench.cfg
            cfg.min_be = rng.randrange(10)
            cfg.max_be = rng.randrange(10)
            cfg.max_retries = rng.randrange(6)
            cfg.sync_be = rng.randrange(9)
            cfg.sync_hold_max = rng.randrange(12)


async def random_run(dut, seed, cycles, reset_every=None):
    bench = Bench(dut, seed)
    await bench.start()
    rng = random.Random(seed)
    driver = Driver(bench, rng)
    bench.cfg.sync_hold_max = 12
    for cycle in range(cycles):
        await driver.cycle()
        if reset_every and cycle % reset_every == reset_every - 1:
            dut._log.info(f"reset at cycle {bench.now} with {len(driver.owed)} outcomes owed")
            await bench.reset(rng.randrange(1, 4))
            driver.owed = []
            # Access in the first cycle after reset
            bench.tsu_valid = rng.random() < 0.5
            await bench.cycle(cmd=driver.random_cmd(), nbr=(rng.randrange(8), 0x10, 1))
        if cycle % 5000 == 4999:
            dut._log.info(f"{cycle + 1} cycles, events {sorted(bench.model.events.items())}")
    return bench.model.events


@cocotb.test()
async def test_random_traffic(dut):
    """Random traffic against the model for 30,000 cycles."""
    events = await random_run(dut, seed=11, cycles=30000)
    dut._log.info(f"events {sorted(events.items())}")
    for name in ("lock", "refused", "countdown", "outcome_draw", "retry_limit", "tsu_grant",
                 "tsu_countdown", "seed", "seed_meets_draw",
                 "tsu_offer_refused", "tsu_hold_refused", "tsu_stop_refused",
                 *(f"outcome{k}" for k in range(5))):
        assert events.get(name, 0) > 0, f"random traffic never reached {name}"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Random traffic with resets in mid-traffic and an access right after each."""
    events = await random_run(dut, seed=23, cycles=12000, reset_every=1500)
    dut._log.info(f"events {sorted(events.items())}")
    assert events.get("lock", 0) > 0
