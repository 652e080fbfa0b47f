"""Unit checks of the reference model."""

import random
from collections import Counter

from dv.model.crc import crc16, fcs_bytes, fcs_ok
from dv.model.flood import (
    APPLY_LATENCY,
    CLASSIFY_DELAY,
    REFUSALS_TO_CLEAR,
    RELEASE_TO_VALID,
    ROOT_SYNC_TO_VALID,
    START_UP_STEPS,
    UNIT_TICKS,
    FloodConfig,
    FloodNode,
    Relay,
    Role,
    Row,
    SyncFrame,
    draw_sequence,
    first_valid,
    late_copy_bound,
    timer_expiry,
)
from dv.model.frames import SyncFields, Template, air_bytes, build_sync_psdu, corrupt, rx_verdict
from dv.model.regmap import REGISTERS, check_header, field, place, timer_ticks, timer_units
from dv.model.regs import RegisterModel, arm_after_write
from dv.model.stampq import StampQueue
from dv.model.timeport import TimePort, whole_ticks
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


def test_cmp_ctrl_select_writes():
    model = RegisterModel()
    select0, select1 = place("SELECT0", 1), place("SELECT1", 1)
    steps = [
        (0x3, 0x3),
        (select0, 0x2),
        (select1 | 0x1, 0x0),
        (select0 | 0x3, 0x1),
        (select1 | 0x2, 0x3),
        (select0 | select1, 0x0),
        (0x2, 0x2),
        (0x1, 0x1),
        (select1 | 0x3, 0x3),
        (0xFFFFFFFF, 0x3),
    ]
    for value, armed in steps:
        model.write("CMP_CTRL", value)
        assert model.read("CMP_CTRL") == armed, f"write {value:#x}: ARM bits {model.read('CMP_CTRL'):#x}"

    # Leave a disarmed one-shot alone when the other channel is written alone
    assert arm_after_write(0x1, select0 | 0x1) == 0x1
    assert arm_after_write(0x1, select1) == 0x1
    assert arm_after_write(0x1, 0x1) == 0x1 and arm_after_write(0x1, 0x3) == 0x3
    assert REGISTERS["CMP_CTRL"].write_only == select0 | select1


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


def test_sync_classified_second_cycle_after_last_byte():
    cfg = FloodConfig(node_id=0x40, sync_period=4 * UNIT_TICKS, root_timeout=10 * UNIT_TICKS)
    node = FloodNode(cfg)
    node.enable(0)
    decision = node.receive_frame(1000, SyncFrame(src=1, root=1, seq=1, hop=0))
    assert CLASSIFY_DELAY == 2 and decision.row == Row.ADOPT
    assert node.timer_start == 1002 and node.last_accept == 1002
    assert node.fit["apply_at"] == 1000 + APPLY_LATENCY
    assert node.deadline() == timer_expiry(1002, 10)

    # Place the end of the start-up on the classification cycle, not the last byte
    late = FloodNode(cfg)
    late.enable(1000)
    assert late.receive_frame(1000 + START_UP_STEPS - CLASSIFY_DELAY, SyncFrame(1, 1, 1, 0)) is None
    assert late.receive_frame(1001 + START_UP_STEPS - CLASSIFY_DELAY, SyncFrame(1, 1, 1, 0)).row == Row.ADOPT


def test_stale_test_uses_timer_of_classification_cycle():
    cfg = FloodConfig(node_id=0x40, sync_period=4 * UNIT_TICKS, root_timeout=47 * UNIT_TICKS)
    for start in (1000, 1023, 1022, 1024):
        node = FloodNode(cfg)
        node.enable(0)
        node.receive_frame(start - CLASSIFY_DELAY, SyncFrame(src=1, root=1, seq=1, hop=0))
        stale = timer_expiry(start, cfg.stale_units())
        early = node.receive_frame(stale - 1 - CLASSIFY_DELAY, SyncFrame(src=2, root=1, seq=2, hop=2))
        assert early.row == Row.OTHER_SENDER, f"start {start}"
        first = node.receive_frame(stale - CLASSIFY_DELAY, SyncFrame(src=2, root=1, seq=2, hop=2))
        assert first.row == Row.ACCEPT and node.timer_start == stale, f"start {start}"


def test_root_sync_and_release_latencies():
    assert (ROOT_SYNC_TO_VALID, RELEASE_TO_VALID) == (2, 3)
    assert first_valid(500, root_sync=True) == 502
    assert first_valid(500) == 503


def test_late_copy_bound_comes_before_timeout():
    for units in (1, 2, 5, 47):
        cfg = FloodConfig(node_id=0x40, sync_period=2 * UNIT_TICKS, root_timeout=units * UNIT_TICKS)
        assert late_copy_bound(units) == (units - 1) * UNIT_TICKS
        for last_byte in range(4096, 4096 + UNIT_TICKS):
            node = FloodNode(cfg)
            node.enable(0)
            node.receive_frame(last_byte, SyncFrame(src=1, root=1, seq=1, hop=0))
            timeout = node.deadline()

            # Time out more than ROOT_TIMEOUT - 1 units after the accepted sync
            assert timeout - node.last_accept > late_copy_bound(units)

            # Classify the latest allowed copy while the node still follows the root
            latest = last_byte + late_copy_bound(units)
            copy = node.receive_frame(latest, SyncFrame(src=2, root=1, seq=1, hop=0))
            assert copy.row == Row.SAME_SEQUENCE and copy.relay_hop is None, f"last byte {last_byte}"
    assert late_copy_bound(0) == 0


# Relay memory restart after four refusals
def relay_sequences(node, root, sequences, now):
    """Feed sequences of a root one period apart and send every relay the model releases."""
    for seq in sequences:
        node.receive(now, SyncFrame(src=root, root=root, seq=seq, hop=0))
        node.advance(now + APPLY_LATENCY + 400)
        if node.relay is not None and node.relay.backoff_until is not None:
            node.commit(node.relay)
            node.tx_done(now + APPLY_LATENCY + 450, node.relay)
        now += node.cfg.sync_period
    return now


def time_out(node, now):
    node.advance(now + node.cfg.root_timeout + UNIT_TICKS)
    assert node.role == Role.UNSYNCED
    return now + node.cfg.root_timeout + 2 * UNIT_TICKS


def restart_config():
    return FloodConfig(node_id=0x40, sync_period=20 * UNIT_TICKS, root_timeout=47 * UNIT_TICKS)


def test_fourth_refusal_clears_memory():
    assert REFUSALS_TO_CLEAR == 4
    node = FloodNode(restart_config())
    node.enable(0)
    now = relay_sequences(node, 0x11, range(38, 41), 1000)
    assert node.last_committed == (0x11, 40)
    now = time_out(node, now)

    # Refuse the restarted root's sequences 1 to 4, clearing the memory at the fourth
    for seq in range(1, 5):
        decision = node.receive(now, SyncFrame(src=0x11, root=0x11, seq=seq, hop=0))
        assert decision.accepted and decision.relay_hop is None, f"seq {seq}: {decision}"
        assert node.refusals == seq % REFUSALS_TO_CLEAR, f"seq {seq}: {node.refusals} refusals"
        expected = None if seq == 4 else (0x11, 40)
        assert node.last_committed == expected, f"seq {seq}: memory {node.last_committed}"
        now += node.cfg.sync_period
    assert [memory for _, memory in node.memory_clears] == [(0x11, 40)]

    # Relay the fifth sync and remember it
    now = relay_sequences(node, 0x11, [5, 6], now)
    assert node.decisions[-2][2].relay_hop == 1
    assert node.last_committed == (0x11, 6)


def test_refusal_count_restarts():
    node = FloodNode(restart_config())
    node.enable(0)
    now = relay_sequences(node, 0x11, range(36, 41), 1000)
    assert node.last_committed == (0x11, 40)
    now = time_out(node, now)

    # Count three late copies, then restart the count with a newer sequence
    for seq in (37, 38, 39):
        assert node.receive(now, SyncFrame(src=0x11, root=0x11, seq=seq, hop=0)).relay_hop is None
        now += node.cfg.sync_period
    assert node.refusals == 3
    decision = node.receive(now, SyncFrame(src=0x11, root=0x11, seq=41, hop=0))
    assert decision.relay_hop == 1 and node.refusals == 0
    node.advance(now + APPLY_LATENCY + 400)
    node.commit(node.relay)
    node.tx_done(now + APPLY_LATENCY + 450, node.relay)
    assert node.last_committed == (0x11, 41)
    now = time_out(node, now + node.cfg.sync_period)

    # Refuse three more copies without clearing the memory, then clear it at the fourth
    for seq in (38, 39, 40):
        assert node.receive(now, SyncFrame(src=0x11, root=0x11, seq=seq, hop=0)).relay_hop is None
        now += node.cfg.sync_period
    assert node.last_committed == (0x11, 41) and node.refusals == 3
    assert node.receive(now, SyncFrame(src=0x11, root=0x11, seq=41, hop=0)).relay_hop is None
    assert node.last_committed is None and node.refusals == 0
    assert node.receive(now + 100, SyncFrame(src=0x11, root=0x11, seq=42, hop=0)).relay_hop == 1


def test_refusal_count_restarted_by_other_root_and_commit():
    node = FloodNode(restart_config())
    node.enable(0)
    now = relay_sequences(node, 0x11, range(38, 41), 1000)
    now = time_out(node, now)

    # Restart the count with an allowed sync of another root whose relay is never sent
    for seq in (1, 2, 3):
        node.receive(now, SyncFrame(src=0x11, root=0x11, seq=seq, hop=0))
        now += 100
    assert node.refusals == 3
    decision = node.receive(now, SyncFrame(src=0x9, root=0x9, seq=500, hop=0))
    assert decision.row == Row.ADOPT and decision.relay_hop == 1 and node.refusals == 0
    assert node.last_committed == (0x11, 40)
    now = time_out(node, now)
    assert node.relay is None
    for seq in (4, 5, 6):
        assert node.receive(now, SyncFrame(src=0x11, root=0x11, seq=seq, hop=0)).relay_hop is None
        now += 100
    assert node.refusals == 3 and node.last_committed == (0x11, 40)

    # Restart the count with a committed relay, which a root sync does not do
    node.commit(Relay(0x40, 1, 0, 0, 0, None, is_root_sync=True))
    assert node.refusals == 3
    node.commit(Relay(0x11, 40, 1, 0, node.epoch, None))
    assert node.refusals == 0 and node.last_committed == (0x11, 40)


def test_refusal_count_restarts_at_epochs():
    node = FloodNode(restart_config())
    node.enable(0)
    now = relay_sequences(node, 0x11, range(38, 41), 1000)
    now = time_out(node, now)
    for seq in (1, 2):
        node.receive(now, SyncFrame(src=0x11, root=0x11, seq=seq, hop=0))
        now += 100
    assert node.refusals == 2

    # Start the count again at a disable, and count the adopting sync as the first of its epoch
    node.disable(now)
    node.enable(now + 10)
    now += 10 + START_UP_STEPS + 10
    assert node.refusals == 0
    assert node.receive(now, SyncFrame(src=0x11, root=0x11, seq=3, hop=0)).row == Row.ADOPT
    assert node.refusals == 1

    # Start it again at a timeout, then clear the memory at the fourth refusal of one epoch
    now = time_out(node, now)
    assert node.refusals == 0
    for seq in (4, 5, 6):
        assert node.receive(now, SyncFrame(src=0x11, root=0x11, seq=seq, hop=0)).relay_hop is None
        now += 100
    assert node.refusals == 3 and node.last_committed == (0x11, 40)
    assert node.receive(now, SyncFrame(src=0x11, root=0x11, seq=7, hop=0)).relay_hop is None
    assert node.last_committed is None
    assert node.receive(now + 100, SyncFrame(src=0x11, root=0x11, seq=8, hop=0)).relay_hop == 1


# TSCH time port
def test_time_port_rules():
    cfg = FloodConfig(node_id=0x40, sync_period=20 * UNIT_TICKS, root_timeout=40 * UNIT_TICKS)
    port = TimePort(FloodNode(cfg), rx_latency=130)
    template = Template.default()
    offset = 5_000_000 << 16
    port.set_enable(10, True)
    assert port.network_time(500) == 500 and not port.sync(500)

    def receive(sfd, hop=0, seq=1):
        x = sfd * 64 - 7 - 130
        psdu = build_sync_psdu(template, SyncFields(root=1, seq=seq, hop=hop, time=x * 1024 + offset))
        last = sfd + len(psdu) + 1
        port.frame(sfd, 7, last, rx_verdict(template, len(psdu), psdu))
        return last

    # Strobe a frame at the hop limit without a point
    last = receive(1000, hop=8)
    assert port.sync_frame(last + 2) and not port.sync_frame(last + 1) and port.flood.fit is None

    # Step on one point at A + 1 without lock, then lock on the second and raise the flag a cycle later
    last = receive(2000)
    apply = last + APPLY_LATENCY
    port.advance(apply + 10)
    assert not port.step(apply) and port.step(apply + 1)
    assert port.network_time(apply) == apply
    assert port.network_time(apply + 1) == whole_ticks(apply + 1, offset)
    assert not port.sync(apply + 10)
    last = receive(apply + 100, seq=2)
    apply = last + APPLY_LATENCY
    port.advance(apply + 10)
    assert port.step(apply + 1) and not port.sync(apply + 1) and port.sync(apply + 2)

    # Clear the flag two cycles after a relock
    port.relock(apply + 50)
    assert port.sync(apply + 51) and not port.sync(apply + 52)
