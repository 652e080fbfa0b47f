"""Unit checks of the TSCH reference model."""

import random

from dv.model.crc import fcs_ok
from dv.model.tsch.frames import (
    ACK,
    BEACON,
    DATA,
    Filter,
    ack_fields,
    air_bytes,
    build_frame,
    enhanced_ack,
    host_air_bytes,
    matching_ack,
    pan_presence,
    parse_header,
    time_correction,
    verdict,
    with_fcs,
)
from dv.model.tsch.queue import (
    ACK_OK,
    CCA_BUSY,
    NOT_SENT,
    OUT_NO_ACK,
    SENT,
    Csma,
    Lfsr,
    TsuFrame,
    TxQueue,
    choose_cell,
    prefetch,
)
from dv.model.tsch.regs import (
    CCA_FAIL,
    DONE,
    FREE,
    LOCKED,
    NO_ACK,
    OK,
    QUEUED,
    REGISTERS,
    check_header,
    hop_words,
    listed,
)
from dv.model.tsch.rx import RxBuffers, apply_record, decide
from dv.model.tsch.schedule import (
    Link,
    Slotframes,
    Template,
    Walker,
    channel_of,
    reached,
)

OWN = Filter(pan_id=0xABCD, short_addr=0x0002, ext_addr=0x1122334455667788)


def data_frame(dst=0x0002, src=0x0001, dsn=7, ar=True, pan=0xABCD, payload=b"hello", version=1):
    return with_fcs(build_frame(DATA, dsn=dsn, dst_pan=pan, dst=dst, src=src, payload=payload, ar=ar,
                                version=version))


def test_header_agrees_with_the_specification():
    assert check_header() == []


def test_register_space():
    assert listed(0x000) and listed(0x090) and not listed(0x094) and not listed(0x0AC)
    assert listed(0x11C) and not listed(0x120) and listed(0x168) and not listed(0x16C)
    assert listed(0x800) and listed(0xFFC)
    assert REGISTERS["CSMA"].reset == 0x00402371


def test_lfsr_first_draw():
    lfsr = Lfsr()
    assert lfsr.draw(2) == 0
    assert lfsr.state == 0xE270


def test_lfsr_period():
    lfsr, seen = Lfsr(), set()
    for _ in range(70000):
        lfsr.draw(0)
        seen.add(lfsr.state)
    assert len(seen) == 65535


def test_pan_presence_version2_table():
    assert pan_presence(2, 0, 0, False) == (False, False)
    assert pan_presence(2, 0, 0, True) == (True, False)
    assert pan_presence(2, 2, 0, False) == (True, False)
    assert pan_presence(2, 2, 0, True) == (False, False)
    assert pan_presence(2, 0, 3, False) == (False, True)
    assert pan_presence(2, 0, 2, True) == (False, False)
    assert pan_presence(2, 3, 3, False) == (True, False)
    assert pan_presence(2, 3, 3, True) == (False, False)
    assert pan_presence(2, 2, 3, False) == (True, True)
    assert pan_presence(2, 3, 2, True) == (True, False)
    assert pan_presence(1, 2, 2, True) == (True, False)
    assert pan_presence(0, 2, 2, False) == (True, True)


def test_header_round_trip():
    body = build_frame(DATA, dsn=9, dst_pan=0xABCD, dst=0x0002, src=bytes(range(8)), ar=True)
    header = parse_header(body)
    assert header.dsn == 9 and header.dst_pan == 0xABCD and header.dst_short == 2
    assert header.src_addr == bytes(range(8)) and header.key() == 0x0100 and header.length == len(body)


def test_filter_and_ack_need():
    unicast = verdict(data_frame(), OWN)
    assert unicast.kept and unicast.needs_ack
    broadcast = verdict(data_frame(dst=0xFFFF), OWN)
    assert broadcast.kept and not broadcast.needs_ack
    other = verdict(data_frame(dst=0x0003), OWN)
    assert not other.kept and not other.needs_ack
    wrong_pan = verdict(data_frame(pan=0x1234), OWN)
    assert not wrong_pan.kept
    assert verdict(data_frame(pan=0xFFFF), OWN).needs_ack
    no_ar = verdict(data_frame(ar=False), OWN)
    assert no_ar.kept and not no_ar.needs_ack
    ext = with_fcs(build_frame(DATA, dsn=1, dst_pan=0xABCD, dst=(0x1122334455667788).to_bytes(8, "little"),
                               src=0x0005, ar=True))
    assert verdict(ext, OWN).needs_ack

    # No short address: only broadcast matches
    unnamed = Filter(pan_id=0xABCD)
    assert not verdict(data_frame(dst=0xFFFE), unnamed).kept
    assert verdict(data_frame(dst=0xFFFF), unnamed).kept

    # ACK frames, short headers and FCS failures
    ack = enhanced_ack(7, (1).to_bytes(2, "little"), 3)
    assert not verdict(ack, OWN).kept
    short = with_fcs(data_frame()[:5])
    assert not verdict(short, OWN).kept
    bad = bytearray(data_frame())
    bad[4] ^= 1
    assert not verdict(bytes(bad), OWN).fcs_good
    assert verdict(short, Filter(promiscuous=True)).kept


def test_enhanced_ack_layout():
    ack = enhanced_ack(0x33, bytes([0x01, 0x00]), -5, nack=True)
    assert ack[:2] == bytes([0x42, 0x2A]) and ack[2] == 0x33 and len(ack) == 11
    assert ack[5:7] == bytes([0x02, 0x0F]) and fcs_ok(ack)
    assert ack_fields(ack) == (-5, True)
    assert matching_ack(ack, 0x33) and not matching_ack(ack, 0x34)
    long_ack = enhanced_ack(1, bytes(range(8)), 2047)
    assert long_ack[:2] == bytes([0x42, 0x2E]) and len(long_ack) == 17
    assert ack_fields(long_ack) == (2047, False)
    assert air_bytes(ack)[0] == 11


def test_time_correction_rounding():
    assert time_correction(1000, 1000, 80) == 0
    assert time_correction(1079, 1000, 80) == 0
    assert time_correction(1080, 1000, 80) == 1
    assert time_correction(1000, 1079, 80) == 0
    assert time_correction(1000, 1080, 80) == -1
    assert time_correction(0, 1 << 30, 1) == -2048
    assert time_correction(1 << 30, 0, 1) == 2047
    assert time_correction(5, (1 << 48) - 5, 1) == 10


def test_host_frame_asn_insertion():
    buffer = bytes(range(40))
    sent = host_air_bytes(buffer, 20, asn_offset=10, asn=0x0102030405)
    assert sent[0] == 22 and sent[11:16] == bytes([5, 4, 3, 2, 1]) and fcs_ok(sent[1:])
    assert sent[1:11] == buffer[:10] and sent[16:21] == buffer[15:20]


def test_instants_and_reached():
    template = Template(us_ticks=1, byte_ticks=8)
    start = (1 << 48) - 3000
    assert template.slot_start(start, 100, 101) == 7000
    assert reached(5, (1 << 48) - 2) and not reached((1 << 48) - 2, 5)
    assert template.host_constraints() == []
    assert Template(us_ticks=1, byte_ticks=8, tx_lead=400, tx_lead_cca=400).host_constraints(400) == []
    assert Template().host_constraints() == []


def test_start_in_the_middle_of_a_list():
    links = [Link(t, tx=True).word() for t in (0, 10, 40, 70)]
    good = Walker(101, links, start_index=3)
    good.start(1_000_051)
    assert good.error is None and good.counter == 50
    wrong = Walker(101, links, start_index=0)
    wrong.start(1_000_051)
    assert wrong.error is not None
    slots = []
    for _ in range(101):
        counter = good.counter
        found = good.walk()
        if found:
            slots.append(counter)
    assert slots == [70, 0, 10, 40] and good.error is None


def test_walker_errors():
    def run(words, size=8, hop_len=1, start=0, slots=8):
        walker = Walker(size, [w.word() for w in words], 0, hop_len)
        walker.start(start)
        for _ in range(slots):
            walker.walk()
        return walker.error

    assert run([Link(1), Link(1), Link(1)]) is not None
    assert run([Link(3), Link(1)]) is not None
    assert run([Link(9)]) is not None
    assert run([Link(2, channel_offset=1)]) is not None
    assert run([Link(2, channel_offset=1)], hop_len=2) is None
    assert run([Link(2, neighbor=8)]) is not None
    assert run([Link(2, neighbor=7), Link(2, neighbor=15)]) is None
    assert run([Link(1)], size=0) is not None


def test_schedule_channels_and_priority():
    frames = {0: (4, [Link(0, rx=True).word(), Link(2, 1, tx=True, neighbor=3).word()], 0),
              1: (3, [Link(0, tx=True, shared=True).word()], 1)}
    schedule = Slotframes.start(100, frames, [3, 7, 11], 3)
    assert all(walker.error is None for walker in schedule.walkers.values())
    slots = [schedule.next_slot() for _ in range(12)]
    assert slots[0][0] == 100 and [h for h, _, _ in slots[0][1]] == [0]
    asn, cands = slots[2]
    assert asn == 102 and [h for h, _, _ in cands] == [0, 1]
    assert cands[0][2] == channel_of(102, [3, 7, 11], 3, 1) == 7
    queue = TxQueue()
    assert choose_cell(cands, queue).kind == "idle"
    assert queue.queue(0, 10, 3)
    plan = choose_cell(cands, queue)
    assert plan.kind == "tx" and plan.handle == 0 and plan.descriptor == 0 and plan.channel == 7
    assert queue.queue(1, 10, 4)
    queue.lock(0)
    plan = choose_cell(cands, queue)
    assert plan.kind == "tx" and plan.handle == 1 and plan.descriptor == 1
    asn, cands = slots[4]
    assert asn == 104 and choose_cell(cands, queue).kind == "rx"


def test_retries_and_backoff():
    queue = TxQueue(csma=Csma(min_be=1, max_be=3, max_retries=2))
    shared = Link(0, tx=True, shared=True, neighbor=2)
    assert queue.queue(1, 20, 2)
    attempts = 0
    while queue.descriptors[1].state != DONE:
        if queue.neighbors[2].window:
            plan, _ = prefetch([(0, shared, 0)], queue)
            assert plan.kind == "idle"
            continue
        plan, _ = prefetch([(0, shared, 0)], queue)
        assert plan.descriptor == 1 and queue.descriptors[1].state == LOCKED
        assert not queue.free(1)
        queue.outcome(1, OUT_NO_ACK, shared=True)
        attempts += 1
    assert attempts == 3 and queue.descriptors[1].result == NO_ACK and queue.descriptors[1].retries == 3
    assert queue.neighbors[2].be == 3

    # CCA failure on a dedicated cell keeps the backoff
    queue = TxQueue(csma=Csma(max_retries=0))
    assert queue.queue(0, 5, 4)
    queue.lock(0)
    queue.outcome(0, CCA_BUSY, shared=False)
    assert queue.descriptors[0].result == CCA_FAIL and queue.neighbors[4].be == 1


def test_queue_order_and_commands():
    queue = TxQueue()
    assert queue.queue(2, 10, 5) and queue.queue(0, 10, 5) and queue.queue(1, 10, 6)
    assert not queue.queue(3, 0, 5) and not queue.queue(3, 126, 5) and not queue.queue(3, 10, 9)
    assert not queue.queue(3, 10, 5, asn_offset=6) and queue.queue(3, 10, 5, asn_offset=5)
    assert not queue.queue(2, 10, 5)
    dedicated = Link(0, tx=True, neighbor=5)
    assert queue.frame_for(dedicated) == 2
    queue.lock(2)
    assert queue.frame_for(dedicated) is None
    queue.outcome(2, NOT_SENT)
    assert queue.descriptors[2].state == QUEUED and queue.frame_for(dedicated) == 2
    assert queue.frame_for(Link(0, tx=True)) == 2
    queue.lock(2)
    assert queue.frame_for(Link(0, tx=True)) == 1
    queue.outcome(2, ACK_OK, correction=-7)
    assert queue.descriptors[2].status_word() == DONE | (0xFF9 << 16)
    assert queue.free(2) and queue.descriptors[2].state == FREE
    assert queue.frame_for(dedicated) == 0
    queue.lock(0)
    queue.outcome(0, SENT)
    assert queue.descriptors[0].result == OK


def test_tsu_frame_window_and_hold():
    lfsr = Lfsr()
    tsu = TsuFrame.offer(lfsr, 2)
    assert tsu.window == 0
    assert tsu.prefetch(True, 64) == "grant"
    tsu = TsuFrame(window=2)
    events = [tsu.prefetch(cell, 64) for cell in (False, True, False, True, True)]
    assert events == [None, None, None, None, "grant"] and tsu.hold == 4
    tsu = TsuFrame(window=0)
    assert [tsu.prefetch(False, 3) for _ in range(3)] == [None, None, "refuse"]


def test_tsu_frame_wins_a_sync_cell():
    queue = TxQueue()
    queue.queue(0, 10, 15)
    link = Link(0, tx=True, sync=True)
    plan, event = prefetch([(0, link, 0)], queue, TsuFrame(window=0))
    assert plan.tsu and plan.descriptor is None and event == "grant"
    assert queue.descriptors[0].state == QUEUED


def test_rx_buffers_and_duplicates():
    queue = TxQueue()
    queue.write_neighbor(0, 0x0001, True)
    buffers = RxBuffers()
    frame = verdict(data_frame(dsn=255), OWN)
    first = decide(frame, buffers.reserve(), queue.neighbors, gets_ack=True)
    assert first.deliver and first.ack and not first.nack and first.record == (0, 255)
    buffers.deliver(0)
    apply_record(queue.neighbors, first)
    again = decide(frame, buffers.reserve(), queue.neighbors, gets_ack=True)
    assert again.ack and not again.deliver and not again.nack
    wrapped = decide(verdict(data_frame(dsn=0), OWN), buffers.reserve(), queue.neighbors, gets_ack=True)
    assert wrapped.deliver and wrapped.record == (0, 0)

    # Full buffers: NACK, and the duplicate test still comes first
    for index in range(7):
        buffers.deliver(index)
    assert buffers.reserve() is None
    overflow = decide(verdict(data_frame(dsn=3), OWN), None, queue.neighbors, gets_ack=True)
    assert overflow.nack and overflow.overflow and overflow.record is None
    assert decide(frame, None, queue.neighbors, gets_ack=True).nack is False
    no_ack = decide(verdict(data_frame(dsn=3), OWN), None, queue.neighbors, gets_ack=False)
    assert no_ack.overflow and not no_ack.ack

    # Rewritten entry clears the record
    queue.write_neighbor(0, 0x0001, True)
    fresh = decide(frame, 2, queue.neighbors, gets_ack=True)
    assert fresh.deliver
    buffers.release(0x7F)
    assert buffers.reserve() == 0
    buffers.deliver(0)
    assert buffers.reserve() == 1


def test_beacons_never_touch_the_record():
    queue = TxQueue()
    queue.write_neighbor(1, 0x0001, True)
    beacon = with_fcs(build_frame(BEACON, dsn=4, src=0x0001, dst=None, src_pan=0xABCD))
    result = decide(verdict(beacon, OWN), 0, queue.neighbors, gets_ack=True)
    assert result.deliver and not result.ack and result.record is None


def test_random_filter_against_parser():
    rng = random.Random(5)
    for _ in range(300):
        version = rng.choice([0, 1, 2])
        dst = rng.choice([None, 0x0002, 0xFFFF, 0x0009, (0x1122334455667788).to_bytes(8, "little")])
        src = rng.choice([None, 0x0001, bytes(range(8))])
        body = build_frame(rng.choice([DATA, BEACON, ACK, 3]), dsn=rng.randrange(256),
                           dst_pan=rng.choice([0xABCD, 0xFFFF, 0x1111]), dst=dst, src=src,
                           ar=rng.random() < 0.5, version=version, payload=bytes(rng.randrange(5)))
        header = parse_header(body)
        assert header is not None and header.length <= len(body)
        result = verdict(with_fcs(body), OWN)
        if result.needs_ack:
            assert result.kept and header.ar and header.src_addr is not None
    assert hop_words(list(range(16))) == [0x76543210, 0xFEDCBA98]
