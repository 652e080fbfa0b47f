"""TSCH time port of cty_tsu, checked cycle by cycle against the model."""

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))

import cocotb  # noqa: E402

from dv.model.flood import APPLY_LATENCY, UNIT_TICKS, FloodConfig, FloodNode  # noqa: E402
from dv.model.frames import air_bytes, corrupt, rx_verdict, with_fcs  # noqa: E402
from dv.model.regmap import ROLE_ROOT, place  # noqa: E402
from dv.model.timeport import TimePort  # noqa: E402
from dv.model.timing import AIR_MASK  # noqa: E402
from dv.tb.env import TsuEnv  # noqa: E402
from test_collision_cases import (  # noqa: E402
    HOP_LIMIT,
    NO_RELAY_HOP,
    NODE_ID,
    ROOT_ID,
    RX_LATENCY,
    TEMPLATE,
    TX_LATENCY,
    Sender,
    access_at,
    data_frame,
    read_status,
    ticks16,
)

TIMEOUT = {"timeout_time": 200, "timeout_unit": "ms"}
SYNC_PERIOD = 20 * UNIT_TICKS
ROOT_TIMEOUT = 40 * UNIT_TICKS
PHASE_ALARM = 80
POINT_GAP = APPLY_LATENCY + 200
FRAME_GAP = 60
JUMP = ticks16(1 << 27)
HIGHER_ROOT = 0x7000


class PortWatch:
    """Samples the four time-port outputs in every cycle, by the edge that ends the cycle."""

    def __init__(self, node):
        self.node = node
        self.values = {}
        self.checked = 0
        self.sync = 0
        self.counts = {"step": 0, "sync_frame": 0, "sync_rise": 0, "sync_fall": 0}
        node.on_edge.append(self._sample)

    def _sample(self, node, edge):
        dut, i = node.dut, node.index
        self.values[edge] = (int(dut.tsu_tsch_network_time[i].value), int(dut.tsu_tsch_sync[i].value),
                             int(dut.tsu_tsch_step[i].value), int(dut.tsu_tsch_sync_frame[i].value),
                             node.in_reset)

    def check(self, run, until):
        """Compare every cycle up to edge `until` with the model of the current run."""
        run.port.advance(run.local(until))
        for edge in range(self.checked + 1, until + 1):
            if edge not in self.values:
                continue
            nt, sync, step, frame, in_reset = self.values[edge]
            if in_reset or edge < run.first_edge:
                assert edge < run.first_edge, f"edge {edge}: reset after the start of the run"
                if in_reset:
                    assert (nt, sync, step, frame) == (0, 0, 0, 0), \
                        f"edge {edge}: time port (nt {nt:#x}, sync {sync}, step {step}, frame {frame}) in reset"
                    self._count_sync(sync)
                continue
            cycle = run.local(edge)
            port = run.port
            wanted = (port.network_time(cycle), int(port.sync(cycle)), int(port.step(cycle)),
                      int(port.sync_frame(cycle)))
            seen = (nt, sync, step, frame)
            assert seen == wanted, (
                f"edge {edge} (local {cycle}): time port (nt, sync, step, sync_frame) "
                f"({nt:#x}, {sync}, {step}, {frame}), model ({wanted[0]:#x}, {wanted[1]}, {wanted[2]}, "
                f"{wanted[3]})")
            self.counts["step"] += step
            self.counts["sync_frame"] += frame
            self._count_sync(sync)
        self.checked = until

    def _count_sync(self, sync):
        if sync != self.sync:
            self.counts["sync_rise" if sync else "sync_fall"] += 1
        self.sync = sync


class Run:
    """One stretch from a reset: the model of the time port and the local time of each edge."""

    def __init__(self, release_edge, cfg):
        self.first_edge = release_edge + 1
        self.port = TimePort(FloodNode(cfg), RX_LATENCY)

    def local(self, edge):
        return edge - self.first_edge

    def edge(self, local):
        return local + self.first_edge


def flood_config(**overrides):
    values = dict(node_id=NODE_ID, sync_period=SYNC_PERIOD, root_timeout=ROOT_TIMEOUT,
                  hop_limit=HOP_LIMIT, phase_alarm=PHASE_ALARM)
    values.update(overrides)
    return FloodConfig(**values)


async def start(dut, seed, ppm):
    env = TsuEnv(dut, nodes=1, ppm=[ppm], seed=seed, watchdog_cycles=400_000)
    await env.start()
    node = env.nodes[0]
    watch = PortWatch(node)
    release = await node.reset()
    run = Run(release, flood_config())
    dut._log.info("seed %d, clock at %+.1f ppm, first cycle out of reset ends at edge %d", seed, ppm,
                  run.first_edge)

    # Tie the model's cycles to the local counter, which reads zero in the first cycle after reset
    snap = await node.snapshot()
    assert node.local_at(run.first_edge, snap) == 0, "local counter not zero in the first cycle after reset"
    await node.configure(node_id=NODE_ID, template=TEMPLATE, tx_latency=TX_LATENCY, rx_latency=RX_LATENCY,
                         hop_comp=0, sync_period=SYNC_PERIOD, root_timeout=ROOT_TIMEOUT, hop_limit=HOP_LIMIT,
                         SLEW_MAX=0, PHASE_ALARM=PHASE_ALARM)
    sender = Sender(node, snap, root=ROOT_ID)
    return env, node, watch, run, sender


async def write_ctrl(node, run, edge, enable=None, eligible=None, relock=False):
    """Write CTRL with its access phase ending at `edge` and tell the model."""
    value = node.model.values["CTRL"] & ~place("RELOCK", 1)
    if enable is not None:
        value = value & ~place("ENABLE", 1) | place("ENABLE", int(enable))
    if eligible is not None:
        value = value & ~place("ROOT_ELIGIBLE", 1) | place("ROOT_ELIGIBLE", int(eligible))
        run.port.set_root_eligible(eligible)
    if relock:
        value |= place("RELOCK", 1)
    await access_at(node, edge, "CTRL", write=True, data=value)
    node.model.values["CTRL"] &= ~place("RELOCK", 1)
    access = run.local(edge)
    if enable is not None:
        run.port.set_enable(access + 1, enable)
    if relock:
        run.port.relock(access)


def send(node, run, air, lead=8, sfd_edge=None, phase=21, received=None):
    """Drive one frame from its SFD; `received` cuts it short. Returns the edge of its last byte."""
    sfd_edge = node.last_edge() + lead if sfd_edge is None else sfd_edge
    taken = air if received is None else air[:received]
    last = node.rx.send_frame(sfd_edge, taken, phase)
    verdict = rx_verdict(TEMPLATE, air[0], taken[1:], hop_limit=HOP_LIMIT)
    decision = run.port.frame(run.local(sfd_edge), phase, run.local(last), verdict)
    node.log.info("frame of %d bytes, SFD at edge %d, last byte at %d: %s%s", len(taken), sfd_edge, last,
                  verdict.kind, f", {decision.row.value}" if decision is not None else "")
    return last


def sync_air(sender, offset, hop=NO_RELAY_HOP, root=None, sfd_edge=None, phase=21):
    """Air bytes of a sync frame whose point lies at T - x = offset (48.16), with its SFD edge."""
    sender.seq = (sender.seq + 1) & 0xFFFF
    x = (sender.local(sfd_edge) * 64 - phase - RX_LATENCY) & ((1 << 54) - 1)
    psdu = sender.psdu(sender.seq, hop, (x * 1024 + offset) & AIR_MASK)
    if root is not None:
        psdu = bytearray(psdu[:-2])
        start = TEMPLATE.length
        psdu[start:start + 2] = root.to_bytes(2, "little")
        psdu = with_fcs(bytes(psdu))
    return air_bytes(psdu)


async def point(node, run, sender, offset, wait=POINT_GAP, **kwargs):
    """Send a sync frame at `offset` and wait until after its fit would apply."""
    sfd_edge = node.last_edge() + 8
    last = send(node, run, sync_air(sender, offset, sfd_edge=sfd_edge, **kwargs), sfd_edge=sfd_edge)
    await node.wait_edge(last + wait)
    return last


@cocotb.test(**TIMEOUT)
async def test_time_port_steps_and_sync(dut):
    """Steps before lock and at a relock, the sync flag through lock, relock, alarm and root, and a reset."""
    env, node, watch, run, sender = await start(dut, 301, 27.0)
    offset = ticks16(7_777_777.25)

    # Run on the local counter until the first fit
    await write_ctrl(node, run, node.last_edge() + 4, enable=True)
    await node.wait_edge(node.last_edge() + 300)
    watch.check(run, node.last_edge())

    # Step on one point, then step and lock on the second, then slew a third on the line
    for _ in range(3):
        await point(node, run, sender, offset)
        watch.check(run, node.last_edge())
    current = await read_status(node)
    assert current["LOCKED"] and current["IN_SYNC"], f"not in sync after three points: {current}"

    # Relock a follower, then step onto a line that a jump of the offset starts
    await write_ctrl(node, run, node.last_edge() + 4, relock=True)
    await node.wait_edge(node.last_edge() + 20)
    watch.check(run, node.last_edge())
    offset += JUMP
    for _ in range(2):
        await point(node, run, sender, offset)
        watch.check(run, node.last_edge())

    # Raise the phase alarm with a locked fit that jumps, then take the root role by timeout
    offset += JUMP
    await point(node, run, sender, offset)
    watch.check(run, node.last_edge())
    current = await read_status(node)
    assert current["LOCKED"] and not current["IN_SYNC"], f"phase alarm expected: {current}"
    await write_ctrl(node, run, node.last_edge() + 4, eligible=True)
    due = run.edge(run.port.flood.deadline())
    await node.wait_edge(due + 40)
    watch.check(run, node.last_edge())
    current = await read_status(node)
    assert current["ROLE"] == ROLE_ROOT and not current["IN_SYNC"], f"root out of sync expected: {current}"
    assert watch.values[node.last_edge()][1] == 1, "sync flag low at a root out of sync"

    # Relock the root, which clears lock for one cycle without a change of the flag
    await write_ctrl(node, run, node.last_edge() + 4, relock=True)
    await node.wait_edge(node.last_edge() + 2 * SYNC_PERIOD)
    watch.check(run, node.last_edge())

    # Reset and run on the local counter again
    release = await node.reset()
    run = Run(release, flood_config())
    await node.wait_edge(release + 500)
    watch.check(run, node.last_edge())

    dut._log.info("time port checked over %d cycles: %s", watch.checked, watch.counts)
    assert watch.counts["step"] == 4, f"{watch.counts['step']} step strobes, expected 4"
    assert watch.counts["sync_rise"] >= 3 and watch.counts["sync_fall"] >= 2, f"{watch.counts}"


@cocotb.test(**TIMEOUT)
async def test_time_port_sync_frames(dut):
    """The sync-frame strobe for every kind of received frame and around enable changes."""
    env, node, watch, run, sender = await start(dut, 302, -61.0)
    offset = ticks16(123_456.5)
    await write_ctrl(node, run, node.last_edge() + 4, enable=True)
    await node.wait_edge(node.last_edge() + 100)

    # Frames of every verdict, FRAME_GAP cycles apart
    def header_air(change):
        sfd_edge = node.last_edge() + 8
        psdu = bytearray(sync_air(sender, offset, sfd_edge=sfd_edge)[1:-2])
        change(psdu)
        return air_bytes(with_fcs(bytes(psdu))), sfd_edge

    async def frame(air, sfd_edge=None, received=None):
        last = send(node, run, air, sfd_edge=sfd_edge, received=received)
        await node.wait_edge(last + FRAME_GAP)
        return last

    async def sync_frame(**kwargs):
        sfd_edge = node.last_edge() + 8
        return await frame(sync_air(sender, offset, sfd_edge=sfd_edge, **kwargs), sfd_edge=sfd_edge)

    await frame(air_bytes(data_frame()))
    good = sync_air(sender, offset, sfd_edge=node.last_edge() + 8)
    await frame(air_bytes(corrupt(good[1:], 12)))
    await frame(*header_air(lambda psdu: psdu.append(0)))
    await frame(*header_air(lambda psdu: psdu.__setitem__(0, psdu[0] ^ 0x01)))
    await frame(bytes([1, 0x55]))
    await sync_frame(hop=HOP_LIMIT)
    await sync_frame(root=NODE_ID)

    # Cut a frame short with the SFD of a frame at the hop limit
    sfd_edge = node.last_edge() + 8
    truncated = send(node, run, sync_air(sender, offset, sfd_edge=sfd_edge), sfd_edge=sfd_edge, received=15)
    await frame(sync_air(sender, offset, hop=HOP_LIMIT, sfd_edge=truncated + 1), sfd_edge=truncated + 1)

    # Adopt the root, then a higher root and an older sequence are dropped
    await sync_frame()
    await sync_frame(root=HIGHER_ROOT)
    sender.seq -= 3
    await sync_frame()
    sender.seq += 3
    await node.wait_edge(node.last_edge() + POINT_GAP)
    watch.check(run, node.last_edge())

    # Clear enable in the cycle before the last byte, in its cycle and in the cycle after it
    for relative in (-2, -1, 0, 1):
        sfd_edge = node.last_edge() + 8
        air = sync_air(sender, offset, sfd_edge=sfd_edge)
        last = sfd_edge + len(air)
        node.rx.send_frame(sfd_edge, air, 21)
        await write_ctrl(node, run, last + relative, enable=False)
        verdict = rx_verdict(TEMPLATE, air[0], air[1:], hop_limit=HOP_LIMIT)
        run.port.frame(run.local(sfd_edge), 21, run.local(last), verdict)
        await node.wait_edge(last + FRAME_GAP)
        watch.check(run, node.last_edge())
        dut._log.info("enable cleared at %+d from the last byte: strobe %s", relative,
                      any(watch.values[edge][3] for edge in range(last, last + FRAME_GAP)))
        await write_ctrl(node, run, node.last_edge() + 4, enable=True)
        await node.wait_edge(node.last_edge() + 100)

    # A frame while disabled, then one classified in the start-up of an enable in the cycle before its SFD
    await write_ctrl(node, run, node.last_edge() + 4, enable=False)
    await sync_frame()
    sfd_edge = node.last_edge() + 12
    air = sync_air(sender, offset, sfd_edge=sfd_edge)
    node.rx.send_frame(sfd_edge, air, 21)
    await write_ctrl(node, run, sfd_edge - 2, enable=True)
    run.port.frame(run.local(sfd_edge), 21, run.local(sfd_edge + len(air)),
                   rx_verdict(TEMPLATE, air[0], air[1:], hop_limit=HOP_LIMIT))
    await node.wait_edge(node.last_edge() + POINT_GAP)
    watch.check(run, node.last_edge())

    dut._log.info("time port checked over %d cycles: %s", watch.checked, watch.counts)
    assert watch.counts["sync_frame"] == 8, f"{watch.counts['sync_frame']} sync-frame strobes, expected 8"
