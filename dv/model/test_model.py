"""Unit checks of the reference model."""

import random
from collections import Counter

from dv.model.crc import crc16, fcs_bytes, fcs_ok
from dv.model.flood import (
    APPLY_LATENCY,
    START_UP_STEPS,
    UNIT_TICKS,
    FloodConfig,
    FloodNode,
    Relay,
    Role,
    Row,
    SyncFrame,
    draw_sequence,
    timer_expiry,
)
from dv.model.frames import SyncFields, Template, air_bytes, build_sync_psdu, corrupt, rx_verdict
from dv.model.regmap import REGISTERS, check_header, field, timer_ticks, timer_units
from dv.model.stampq import StampQueue
from dv.model.timing import (
    first_edge_at_or_after,
    inserted_time,
    period_fs,
    phase_word,
    rx_stamp,
    tx_capture_local,
    tx_stamp,
    tx_time,
)


def test_crc_known_answer():
    assert crc16(b"123456789") == 0x2189


def test_crc_residue_is_zero():
    rng = random.Random(3)
    for _ in range(50):
        body = bytes(rng.randrange(256) for _ in range(rng.randrange(1, 40)))
        assert fcs_ok(body + fcs_bytes(body))
        assert not fcs_ok(corrupt(body + fcs_bytes(body), rng.randrange(len(body))))


def test_worked_example():
    assert rx_stamp(0x10000, 17, 130) == 0x3FFF6D
    assert tx_stamp(5000, 200) == 320200
    assert tx_capture_local(5000, 200) == 5003
    assert tx_time(0x0000_1234_5678_8000, 200) == 0x0000_1234_5678_A000


def test_stamp_wraps():
    assert rx_stamp(0, 1, 0) == (1 << 54) - 1
    assert tx_capture_local((1 << 48) - 1, 64) == 0


def test_phase_word_range():
    tick = period_fs(37)
    assert phase_word(1000 + tick // 2, 1000, tick) == 32
    assert phase_word(1000, 1000, tick) == 0
    assert phase_word(1000 + tick - 1, 1000, tick) == 63


def test_period_ppm():
    assert period_fs(0) == 12_500_000
    assert period_fs(200) < period_fs(199) < period_fs(0) < period_fs(-200)


def test_first_edge():
    assert first_edge_at_or_after(25, 5, 10) == (2, 25)
    assert first_edge_at_or_after(26, 5, 10) == (3, 35)


def test_sync_frame_round_trip():
    template = Template.default()
    fields = SyncFields(root=7, seq=0x1234, hop=0, time=inserted_time(0x55 << 16, 10), corr=10 << 10)
    psdu = build_sync_psdu(template, fields)
    assert len(psdu) == template.sync_length()
    assert psdu[2] == 0x34
    assert air_bytes(psdu)[0] == len(psdu)
    verdict = rx_verdict(template, len(psdu), psdu)
    assert verdict.is_sync and verdict.fields.time == fields.time and verdict.fields.src == 1


def test_verdict_kinds():
    template = Template.default()
    psdu = build_sync_psdu(template, SyncFields(root=1, seq=1))
    assert rx_verdict(template, len(psdu), corrupt(psdu, 4)).kind == "fcs_error"
    assert rx_verdict(template, len(psdu), psdu[:-3]).kind == "truncated"
    assert rx_verdict(template, 1, b"").kind == "short"
    assert rx_verdict(template, len(psdu), psdu, hop_limit=0).kind == "hop_limit"
    other = Template(template.header, template.mask, template.length - 1, template.src_offset)
    assert rx_verdict(other, len(psdu), psdu).kind == "other"


def test_template_words():
    words = Template.default().register_words()
    assert words["TMPL0"] & 0xFF == 0x41
    assert field(words["TMPL_CFG"], "TMPL_LEN") == 10


def test_queue_order_and_overflow():
    queue = StampQueue()
    for tag in range(2):
        queue.cycle(rx_alloc=(tag, 100 + tag))
        queue.cycle(ready=[(False, tag)])
    queue.cycle(tx_alloc=200)
    queue.cycle(ready=[(True, None)])
    queue.cycle(rx_alloc=(2, 102))
    queue.cycle(ready=[(False, 2)])
    assert queue.head().stamp == 100
    events = queue.cycle(rx_alloc=(3, 103))
    assert events["overflow"] and queue.head().stamp == 101


def test_queue_pop_before_allocation():
    queue = StampQueue()
    for tag in range(4):
        queue.cycle(rx_alloc=(tag, tag))
        queue.cycle(ready=[(False, tag)])
    events = queue.cycle(pop=True, rx_alloc=(4, 4))
    assert not events["overflow"] and queue.occupancy() == 4


def test_queue_pop_misses_entry_becoming_ready():
    queue = StampQueue()
    queue.cycle(rx_alloc=(0, 5))
    events = queue.cycle(pop=True, ready=[(False, 0)])
    assert events["popped"] is None and queue.head().stamp == 5


def test_register_reset_values():
    assert REGISTERS["BACKOFF"].reset == 0x0834_0050
    assert REGISTERS["SLEW"].reset == 0xFFFF_000C
    assert REGISTERS["SYNC_PERIOD"].reset * 256 == 80_000_000
    assert REGISTERS["ROOT_TIMEOUT"].reset * 256 == 400_000_000


def test_timer_units_round_up():
    assert timer_units(4000) == 16 and timer_units(1500) == 6
    assert timer_units(4096) == 16 and timer_ticks(timer_units(5000)) == 5120


def test_header_agrees():
    assert check_header() == []


# Flood timers, start-up draws and relay memory
def test_timer_expiry_follows_boundaries():
    assert timer_expiry(100, 0) == 101
    assert timer_expiry(100, 1) == 256
    assert timer_expiry(254, 1) == 256
    assert timer_expiry(255, 1) == 512
    assert timer_expiry(100, 3) == 768
    assert timer_expiry(100, 1, origin=7) == 263


def test_root_syncs_one_period_apart():
    cfg = FloodConfig(node_id=5, root_eligible=True, sync_period=20 * UNIT_TICKS,
                      root_timeout=47 * UNIT_TICKS, backoff_unit=32, backoff_exp=3)
    node = FloodNode(cfg, prescaler_origin=3)
    node.enable(1000)
    election = timer_expiry(1000 + START_UP_STEPS, 47, origin=3) + node.stagger
    assert node.deadline() == election
    node.advance(election + 5 * cfg.sync_period)
    times = [at for at, _ in node.sync_requests]
    assert times[0] == election and len(times) == 6
    assert times[1] == timer_expiry(election, 20, origin=3)
    assert all(later - earlier == cfg.sync_period for earlier, later in zip(times[1:], times[2:]))
    assert [seq for _, seq in node.sync_requests] == [1, 2, 3, 4, 5, 6]


def test_start_up_stagger_uses_every_bit():
    for exp in range(1, 6):
        values = {draw_sequence(node_id, exp, 1)[0] for node_id in range(1, 65)}
        assert values == set(range(1 << exp)), f"exp {exp}: staggers {sorted(values)}"
        for low in range(256):
            counts = Counter(draw_sequence((high << 8) | low, exp, 1)[0] for high in range(256))
            assert max(counts.values()) <= 256 // (1 << exp) + 1, f"exp {exp}, low byte {low:#x}"


def test_start_up_ignores_frames_and_starts_timer():
    cfg = FloodConfig(node_id=0x40, root_timeout=10 * UNIT_TICKS)
    node = FloodNode(cfg)
    node.enable(500)
    assert node.receive(534, SyncFrame(src=1, root=1, seq=1, hop=0)) is None
    assert node.receive(535, SyncFrame(src=1, root=1, seq=1, hop=0)).row == Row.ADOPT
    assert node.timer_start == 535


def test_late_copy_is_not_relayed():
    cfg = FloodConfig(node_id=0x40, sync_period=20 * UNIT_TICKS, root_timeout=47 * UNIT_TICKS)
    node = FloodNode(cfg)
    node.enable(0)
    now = 1000
    for seq in (1, 2, 3):
        decision = node.receive(now, SyncFrame(src=0x11, root=0x11, seq=seq, hop=0))
        assert decision.relay_hop == 1
        node.advance(now + APPLY_LATENCY + 400)
        if node.relay is not None and node.relay.backoff_until is not None:
            node.commit(node.relay)
            node.tx_done(now + APPLY_LATENCY + 450, node.relay)
        now += cfg.sync_period
    assert node.last_committed == (0x11, 3)

    # Time out, then hear copies of sequences 2 and 3 and a new sequence 4
    node.advance(now + cfg.root_timeout + UNIT_TICKS)
    assert node.role == Role.UNSYNCED
    now += cfg.root_timeout + 2 * UNIT_TICKS
    late = node.receive(now, SyncFrame(src=0x11, root=0x11, seq=2, hop=0))
    assert late.row == Row.ADOPT and late.relay_hop is None
    again = node.receive(now + 100, SyncFrame(src=0x11, root=0x11, seq=3, hop=0))
    assert again.row == Row.ACCEPT and again.relay_hop is None
    newer = node.receive(now + 200, SyncFrame(src=0x11, root=0x11, seq=4, hop=0))
    assert newer.relay_hop == 1

    # Another root is relayed whatever its sequence
    other = FloodNode(cfg)
    other.enable(0)
    other.last_committed = (0x11, 3)
    assert other.receive(100, SyncFrame(src=0x9, root=0x9, seq=2, hop=0)).relay_hop == 1


def test_root_sync_is_not_remembered():
    cfg = FloodConfig(node_id=0x40)
    node = FloodNode(cfg)
    node.last_committed = (0x11, 7)
    node.commit(Relay(0x40, 1, 0, 0, 0, None, is_root_sync=True))
    assert node.last_committed == (0x11, 7)


def test_parent_goes_stale_after_two_periods():
    cfg = FloodConfig(node_id=0x40, sync_period=4 * UNIT_TICKS, root_timeout=47 * UNIT_TICKS)
    node = FloodNode(cfg, prescaler_origin=0)
    node.enable(0)
    node.receive(1000, SyncFrame(src=1, root=1, seq=1, hop=0))
    stale = timer_expiry(1000, 8)
    assert not node.parent_stale(stale - 1) and node.parent_stale(stale)
    assert stale - 1000 <= cfg.stale_after()
