"""cocotb tests of cty_regress."""

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

LOCAL_MOD = 1 << 48
STAMP_MOD = 1 << 54
AIR_MOD = 1 << 64
RATE_W = 30
RATE_FRAC = 40
APPLY_DELAY = 4000
FIT_MARGIN = 200
TABLE_DEPTH = 8
AGE_DEFAULT = 0x1_DCD6
# Larger limits act as 0x2_0000, the age that dx can span
AGE_MAX = 0x2_0000
AGE_UNIT = 1 << 16
OUTLIER_DEFAULT = 512
# Offsets in 1/64 tick: drop a point this far from the newest, flush at a jump this far
OFFSET_DROP = 1 << 31
OFFSET_FAR = 1 << 32
TICK_NS = 12.5
# The fit sees x in units of 2^7 ticks, that is stamp >> 13.
X_UNIT_SHIFT = 13
TEN_SECONDS = 800_000_000
NOISE_TICKS = 20.0 / TICK_NS
RATE_TOL_PPM = 0.01
PRED_TOL_NS = 2.0
# A sync frame of a three-byte header lasts about 23 bytes on air.
FRAME_TICKS = 23 * 2560
FIT_WAIT = APPLY_DELAY + 100


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Point:
    """One sync point as flood hands it over."""

    def __init__(self, x, t, id_=0):
        self.x = x % STAMP_MOD
        self.t = t % AIR_MOD
        self.id = id_

    @property
    def offset(self):
        """T - x in 2^-16 tick, modulo 2^64."""
        return (self.t - (self.x << 10)) % AIR_MOD

    @property
    def offset64(self):
        """T - x in 1/64 tick with T truncated, modulo 2^54, as the design keeps it."""
        return ((self.t >> 10) - self.x) % STAMP_MOD

    def dy64(self, ref):
        return signed(self.offset64 - ref.offset64, 54)

    def dx(self, ref):
        return signed(self.x - ref.x, 54) / 64.0

    def dy(self, ref):
        return signed(self.offset - ref.offset, 64) / 65536.0


class Line:
    """A fitted line relative to a reference point; rate is None when the rate was kept."""

    def __init__(self, ref, rate, intercept, points, slope=None):
        self.ref = ref
        self.rate = rate
        self.intercept = intercept
        self.points = points
        self.slope = rate if slope is None else slope


class RegressModel:
    """Table, rejection rules and fit of the specification, on float64 polyfit.

    The table is a window over the last eight points written. A point removed
    as an outlier or aged out leaves its slot empty until a newer point
    overwrites it, as in the circular buffer of the design.
    """

    def __init__(self, age_limit=AGE_DEFAULT, outlier_limit=OUTLIER_DEFAULT):
        self.age_limit = age_limit
        self.outlier_limit = outlier_limit
        self.window = []
        self.removed = set()
        self.suspect = None
        self.newest = None
        self.rate = 0.0

    def flush(self):
        self.window = []
        self.removed = set()
        self.suspect = None

    @property
    def table(self):
        return [p for p in self.window if id(p) not in self.removed]

    def remove(self, point):
        self.removed.add(id(point))

    def fit(self, points, newest):
        if len(points) == 1:
            return Line(newest, None, 0.0, list(points), self.rate)
        dx = np.array([p.dx(newest) for p in points])
        dy = np.array([p.dy(newest) for p in points])
        if len({p.x >> X_UNIT_SHIFT for p in points}) == 1:
            # No spread at the resolution of x: keep the rate, fit the offset
            return Line(newest, None, float(np.mean(dy - self.rate * dx)), list(points), self.rate)
        rate, intercept = np.polyfit(dx, dy, 1)
        return Line(newest, float(rate), float(intercept), list(points))

    @staticmethod
    def residuals(line):
        return [(p.dy(line.ref) - line.intercept - line.slope * p.dx(line.ref)) * 64.0
                for p in line.points]

    def add(self, point):
        """Write a point and return the Line of its fit (rate None for n = 1)."""
        # Flush the older points after an offset jump, kept across an epoch change
        if self.newest is not None and abs(point.dy64(self.newest)) >= OFFSET_FAR:
            self.flush()
        self.newest = point
        self.window = (self.window + [point])[-TABLE_DEPTH:]
        live = {id(p) for p in self.window}
        self.removed &= live

        # Drop aged and saturating points
        age_limit = min(self.age_limit, AGE_MAX)
        for p in self.table:
            if -p.dx(point) > age_limit * AGE_UNIT or abs(p.dy64(point)) >= OFFSET_DROP:
                self.remove(p)

        points = self.table
        line = self.fit(points, point)
        suspect, self.suspect = self.suspect, None
        if len(points) >= 4:
            errors = self.residuals(line)
            worst = max(range(len(errors)), key=lambda i: abs(errors[i]))
            if abs(errors[worst]) > self.outlier_limit:
                if points[worst] is point and suspect is not None and id(suspect) in live:
                    # Step confirmed by the next point
                    for p in points[:-1]:
                        self.remove(p)
                    self.removed.discard(id(suspect))
                    line = self.fit(self.table, point)
                elif points[worst] is point:
                    self.suspect = point
                    self.remove(point)
                    older = self.table
                    line = self.fit(older, older[-1])
                else:
                    self.remove(points[worst])
                    line = self.fit(self.table, point)
        if line.rate is not None:
            self.rate = line.rate
        return line


class Fit:
    """A fit as captured at the harness."""

    def __init__(self, dut):
        self.count = int(dut.fit_count.value)
        self.epoch = int(dut.fit_epoch.value)
        self.id = int(dut.fit_id.value)
        self.points = int(dut.fit_points.value)
        self.rate = signed(int(dut.fit_rate.value), RATE_W)
        self.apply_at = int(dut.fit_apply_at.value)
        self.target = int(dut.fit_target.value)
        self.local = int(dut.fit_local.value)

    @property
    def rate_ratio(self):
        return self.rate / 2.0**RATE_FRAC


def prediction_error(fit, line, model_rate, ahead):
    """Hardware minus reference network time at apply_at + ahead, in ticks."""
    ref = line.ref
    base = (fit.target - (fit.apply_at << 16) - ref.offset) % AIR_MOD
    hardware = signed(base, 64) / 65536.0
    span = signed((fit.apply_at << 6) - ref.x, 54) / 64.0
    reference = line.intercept + model_rate * span
    return hardware - reference + (fit.rate_ratio - model_rate) * ahead


class Bench:
    """Clock, reset, local counter and point driver around cty_regress_tb."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.latencies = []
        self.id = 0

    async def start(self, age_limit=AGE_DEFAULT, outlier_limit=OUTLIER_DEFAULT, epoch=1):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, TICK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.local_load.value = 0
        dut.local_value.value = 0
        dut.cfg_age_limit.value = age_limit
        dut.cfg_outlier_limit.value = outlier_limit
        dut.point_valid.value = 0
        dut.point_epoch.value = 0
        dut.point_id.value = 0
        dut.point_x.value = 0
        dut.point_time.value = 0
        dut.epoch.value = epoch
        self.epoch = epoch
        await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)

    async def set_local(self, value):
        """Load the counter so that the next cycle reads value."""
        self.dut.local_load.value = 1
        self.dut.local_value.value = value % LOCAL_MOD
        await FallingEdge(self.dut.clk)
        self.dut.local_load.value = 0
        assert int(self.dut.local_time.value) == value % LOCAL_MOD

    async def set_epoch(self, epoch):
        self.dut.epoch.value = epoch
        self.epoch = epoch
        await FallingEdge(self.dut.clk)

    async def send(self, point, epoch=None, with_epoch=None):
        """Drive a point for one cycle and return its arrival local time."""
        dut = self.dut
        dut.point_valid.value = 1
        dut.point_epoch.value = self.epoch if epoch is None else epoch
        dut.point_id.value = point.id
        dut.point_x.value = point.x
        dut.point_time.value = point.t
        if with_epoch is not None:
            dut.epoch.value = with_epoch
            self.epoch = with_epoch
        arrival = int(dut.local_time.value)
        await FallingEdge(dut.clk)
        dut.point_valid.value = 0
        return arrival

    def next_id(self):
        self.id = (self.id + 1) % 256
        return self.id

    async def settle(self, cycles=FIT_WAIT):
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)

    async def point_and_fit(self, point, arrival_local=None):
        """Send a point at arrival_local and wait out its fit; returns (arrival, fit or None)."""
        dut = self.dut
        if arrival_local is not None:
            await self.set_local(arrival_local)
        fits = int(dut.fit_count.value)
        drops = int(dut.drop_count.value)
        arrival = await self.send(point)
        await self.settle()
        if int(dut.fit_count.value) == fits:
            return arrival, None
        assert int(dut.fit_count.value) == fits + 1, "more than one fit for one point"
        assert int(dut.applied_count.value) == 0, "regression raised an applied event"
        fit = Fit(dut)
        self.check_timing(fit, arrival)
        assert int(dut.drop_count.value) == drops, "fit delivered and dropped for one point"
        return arrival, fit

    def check_timing(self, fit, arrival):
        latency = (fit.local - arrival) % LOCAL_MOD
        lead = (fit.apply_at - fit.local) % LOCAL_MOD
        self.latencies.append(latency)
        self.log.info("fit id %d n=%d latency %d cycles, %d cycles before apply_at",
                      fit.id, fit.points, latency, lead)
        assert fit.apply_at == (arrival + APPLY_DELAY) % LOCAL_MOD, \
            f"apply_at {fit.apply_at:#x}, expected arrival {arrival:#x} + {APPLY_DELAY}"
        assert latency <= APPLY_DELAY, f"fit latency {latency} cycles"
        assert lead >= FIT_MARGIN and lead <= APPLY_DELAY, f"fit only {lead} cycles before apply_at"


def check_fit(log, fit, line, model, label=""):
    """Compare one fit with the reference line; returns (rate error ppm, prediction error ns)."""
    assert fit.points == len(line.points), f"{label}fit used {fit.points} points, expected {len(line.points)}"
    model_rate = model.rate
    rate_ppm = abs(fit.rate_ratio - model_rate) * 1e6
    now_ns = abs(prediction_error(fit, line, model_rate, 0)) * TICK_NS
    ahead_ns = abs(prediction_error(fit, line, model_rate, TEN_SECONDS)) * TICK_NS
    log.info("%sn=%d rate %+.6f ppm (numpy %+.6f), error %.5f ppm, offset error %.3f ns now, "
             "%.3f ns 10 s ahead", label, fit.points, fit.rate_ratio * 1e6, model_rate * 1e6,
             rate_ppm, now_ns, ahead_ns)
    assert rate_ppm <= RATE_TOL_PPM, f"{label}rate off by {rate_ppm:.5f} ppm"
    assert ahead_ns <= PRED_TOL_NS, f"{label}offset 10 s ahead off by {ahead_ns:.3f} ns"
    return rate_ppm, ahead_ns


class Scenario:
    """Points of one root seen by one node, on exact integer time grids."""

    def __init__(self, seed, local_start, skew=None, noise=NOISE_TICKS):
        self.rng = np.random.default_rng(seed)
        self.local_start = local_start % LOCAL_MOD
        self.skew = self.rng.uniform(-40e-6, 40e-6) if skew is None else skew
        self.root_start = int(self.rng.integers(0, LOCAL_MOD))
        self.noise = noise

    def point(self, elapsed, id_=0, error=0.0, step=0.0):
        """Point for an SFD elapsed ticks after the start; error shifts the stamp, step the time."""
        jitter = self.rng.normal(0.0, self.noise) if self.noise else 0.0
        x = (self.local_start << 6) + int(round((elapsed + jitter + error) * 64))
        t = (self.root_start << 16) + int(np.floor((elapsed * (1 + self.skew) + step) * 65536))
        return Point(x, t, id_)

    def arrival(self, point):
        return (point.x >> 6) + FRAME_TICKS


# Numerics
async def run_numerics(dut, seeds, wrap_seeds):
    bench = Bench(dut)
    await bench.start()
    worst_rate = worst_pred = 0.0
    worst_rate_all = worst_pred_all = 0.0
    failures = []
    for index, seed in enumerate(seeds):
        if seed in wrap_seeds:
            # Straddle the counter wrap with the eight points
            start = LOCAL_MOD - int(np.random.default_rng(seed).integers(1, 7)) * TEN_SECONDS + 12345
        else:
            start = int(np.random.default_rng(seed).integers(0, LOCAL_MOD - 8 * TEN_SECONDS))
        scenario = Scenario(seed, start)
        model = RegressModel()
        epoch = (index + 2) % 256
        await bench.set_epoch(epoch)
        bench.log.info("seed %d: skew %+.3f ppm, local start %#014x%s", seed, scenario.skew * 1e6,
                       start, " (wrap)" if seed in wrap_seeds else "")
        for k in range(8):
            point = scenario.point(k * TEN_SECONDS + float(scenario.rng.uniform(0, 1000)),
                                   bench.next_id())
            line = model.add(point)
            _, fit = await bench.point_and_fit(point, scenario.arrival(point))
            assert fit is not None, f"seed {seed} point {k}: no fit"
            assert fit.epoch == epoch and fit.id == point.id, f"seed {seed}: fit tagged wrongly"
            if line.rate is None:
                continue
            try:
                rate_ppm, pred_ns = check_fit(bench.log, fit, line, model, f"seed {seed} ")
            except AssertionError as error:
                failures.append(str(error))
                model_rate = model.rate
                rate_ppm = abs(fit.rate_ratio - model_rate) * 1e6
                pred_ns = abs(prediction_error(fit, line, model_rate, TEN_SECONDS)) * TICK_NS
            worst_rate_all = max(worst_rate_all, rate_ppm)
            worst_pred_all = max(worst_pred_all, pred_ns)
            if fit.points == 8:
                worst_rate = max(worst_rate, rate_ppm)
                worst_pred = max(worst_pred, pred_ns)
        assert int(dut.table_points.value) == 8, "table does not hold eight points"
    bench.log.info("NUMERICS seeds=%d n=8 worst_rate_ppm=%.6f worst_pred_ns=%.4f "
                   "(all n>=2: %.6f ppm, %.4f ns; targets %.2f ppm, %.1f ns)", len(seeds),
                   worst_rate, worst_pred, worst_rate_all, worst_pred_all, RATE_TOL_PPM,
                   PRED_TOL_NS)
    bench.log.info("LATENCY max=%d cycles over %d fits", max(bench.latencies), len(bench.latencies))
    assert not failures, f"{len(failures)} fits off target, first: {failures[0]}"


@cocotb.test()
async def test_numerics(dut):
    """Eight points 10 s apart, +/-40 ppm, 20 ns noise, 40 seeds, 8 across the wrap."""
    seeds = list(range(1, 41))
    await run_numerics(dut, seeds, wrap_seeds=set(seeds[::5]))


# Table growth
@cocotb.test()
async def test_every_n(dut):
    """Fits for n = 1 to 8, then two more points through the full table."""
    bench = Bench(dut)
    await bench.start()
    scenario = Scenario(101, 0x1234_5678_9ABC)
    model = RegressModel()
    for k in range(10):
        point = scenario.point(k * TEN_SECONDS, bench.next_id())
        line = model.add(point)
        _, fit = await bench.point_and_fit(point, scenario.arrival(point))
        assert fit is not None, f"point {k}: no fit"
        if k == 0:
            assert fit.points == 1, f"first fit used {fit.points} points"
            assert fit.rate == 0, f"first fit after reset has rate {fit.rate}, none was fitted before"
            error = abs(prediction_error(fit, line, 0.0, 0)) * TICK_NS
            assert error <= PRED_TOL_NS, f"one-point offset off by {error:.3f} ns"
        else:
            check_fit(bench.log, fit, line, model, f"point {k} ")
        expected = min(k + 1, TABLE_DEPTH)
        assert int(dut.table_points.value) == expected, \
            f"table holds {int(dut.table_points.value)}, expected {expected}"


@cocotb.test()
async def test_age_out(dut):
    """AGE_LIMIT drops old points, and a lone point keeps the previous rate."""
    age_limit = 0x3000  # 805,306,368 ticks, a little over 10 s
    bench = Bench(dut)
    await bench.start(age_limit=age_limit)
    scenario = Scenario(202, 0x0000_4000_0000, skew=31e-6, noise=0.5)
    model = RegressModel(age_limit=age_limit)
    for k, elapsed in enumerate([0, 4e8, 7e8, 10e8, 13e8, 16e8]):
        point = scenario.point(elapsed, bench.next_id())
        line = model.add(point)
        _, fit = await bench.point_and_fit(point, scenario.arrival(point))
        assert fit is not None, f"point {k}: no fit"
        if line.rate is not None:
            check_fit(bench.log, fit, line, model, f"age point {k} ")
    previous = fit.rate

    # Send a point long after the rest
    point = scenario.point(16e8 + 12e8, bench.next_id())
    line = model.add(point)
    assert len(line.points) == 1
    _, fit = await bench.point_and_fit(point, scenario.arrival(point))
    assert fit is not None, "lone point gave no fit"
    assert fit.points == 1, f"lone point fit used {fit.points} points"
    assert fit.rate == previous, f"lone point rate {fit.rate}, previous {previous}"
    error = abs(prediction_error(fit, line, previous / 2.0**RATE_FRAC, 0)) * TICK_NS
    assert error <= PRED_TOL_NS, f"lone point offset off by {error:.3f} ns"


@cocotb.test()
async def test_offset_saturation(dut):
    """Points whose offset differs from the newest by 2^31/64 ticks or more are dropped."""
    bench = Bench(dut)
    await bench.start()
    scenario = Scenario(909, 0x0800_0000_0000, skew=12e-6, noise=1.0)
    model = RegressModel()
    for k in range(3):
        point = scenario.point(k * TEN_SECONDS, bench.next_id())
        line = model.add(point)
        _, fit = await bench.point_and_fit(point, scenario.arrival(point))
        assert fit is not None
    previous = fit.rate

    # Step the root time by 40 million ticks
    point = scenario.point(3 * TEN_SECONDS, bench.next_id(), step=40e6)
    line = model.add(point)
    assert len(line.points) == 1
    _, fit = await bench.point_and_fit(point, scenario.arrival(point))
    assert fit is not None, "no fit after the offset jump"
    assert fit.points == 1, f"fit used {fit.points} points, the older ones saturate"
    assert fit.rate == previous, f"rate {fit.rate}, previous {previous}"
    error = abs(prediction_error(fit, line, previous / 2.0**RATE_FRAC, 0)) * TICK_NS
    assert error <= PRED_TOL_NS, f"offset off by {error:.3f} ns"


def check_any_fit(log, fit, line, model, previous, label):
    """Check a fit of any size against the model; previous is the last delivered rate."""
    assert fit is not None, f"{label}no fit"
    assert fit.points == len(line.points), f"{label}fit used {fit.points} points, expected {len(line.points)}"
    if line.rate is not None:
        check_fit(log, fit, line, model, label)
        return fit.rate
    assert fit.rate == previous, f"{label}rate {fit.rate}, last delivered {previous}"
    error = abs(prediction_error(fit, line, previous / 2.0**RATE_FRAC, 0)) * TICK_NS
    log.info("%sn=%d rate kept, offset error %.3f ns", label, fit.points, error)
    assert error <= PRED_TOL_NS, f"{label}offset off by {error:.3f} ns"
    return fit.rate


async def take_point(bench, scenario, model, point, previous, label):
    """Send a point, check its fit and the table size; returns the line and the fit rate."""
    line = model.add(point)
    _, fit = await bench.point_and_fit(point, scenario.arrival(point))
    rate = check_any_fit(bench.log, fit, line, model, previous, label)
    points = int(bench.dut.table_points.value)
    assert points == len(model.table), f"{label}table holds {points}, expected {len(model.table)}"
    return line, rate


# Age limits beyond the dx range
async def run_age_limit(dut, age_limit, count=11):
    bench = Bench(dut)
    await bench.start(age_limit=age_limit)
    scenario = Scenario(303, 0x0100_0000_0000, skew=40e-6, noise=1.0)
    model = RegressModel(age_limit=age_limit)
    bench.log.info("AGE_LIMIT %#x, points 20 s apart at +40 ppm", age_limit)
    previous = 0
    used = []
    for k in range(count):
        point = scenario.point(k * 2 * TEN_SECONDS, bench.next_id())
        line, previous = await take_point(bench, scenario, model, point, previous, f"age point {k} ")
        used.append(len(line.points))
    bench.log.info("points per fit %s", used)
    assert used[-1] == 6, f"last fit used {used[-1]} points, the age limit keeps 100 s"


@cocotb.test()
async def test_age_limit_max(dut):
    """AGE_LIMIT 0x2_0000 keeps points up to about 107 s old."""
    await run_age_limit(dut, 0x2_0000)


@cocotb.test()
async def test_age_limit_over(dut):
    """AGE_LIMIT 0x3_0000 acts as 0x2_0000."""
    await run_age_limit(dut, 0x3_0000)


@cocotb.test()
async def test_age_limit_top(dut):
    """AGE_LIMIT 0xF_FFFF acts as 0x2_0000."""
    await run_age_limit(dut, 0xF_FFFF)


# Offset jumps
async def run_offset_jump(dut, jump, skew, seed, leading=4):
    """Points on the line, one point jump (1/64 tick) off the next point, then three more."""
    bench = Bench(dut)
    await bench.start()
    scenario = Scenario(seed, 0x0600_0000_0000, skew=skew, noise=1.0)
    model = RegressModel()
    previous = 0
    for k in range(leading):
        point = scenario.point(k * TEN_SECONDS, bench.next_id())
        _, previous = await take_point(bench, scenario, model, point, previous, f"point {k} ")

    # Place the jumped point's offset exactly jump above the next point's
    stamp = scenario.point(leading * TEN_SECONDS, bench.next_id())
    newest = scenario.point((leading + 1) * TEN_SECONDS, bench.next_id())
    jumped = Point(stamp.x, ((newest.offset64 + jump + stamp.x) % STAMP_MOD) << 10, stamp.id)
    assert jumped.dy64(newest) == signed(jump, 54), "jumped point built wrongly"
    bench.log.info("jumped point %+d/64 ticks from the next point", jump)
    _, previous = await take_point(bench, scenario, model, jumped, previous, "jumped point ")
    line, previous = await take_point(bench, scenario, model, newest, previous, "next point ")
    assert all(p is not jumped for p in line.points), "the model kept the jumped point"

    for k in range(leading + 2, leading + 5):
        point = scenario.point(k * TEN_SECONDS, bench.next_id())
        _, previous = await take_point(bench, scenario, model, point, previous, f"point {k} ")


@cocotb.test()
async def test_offset_drop_positive(dut):
    """An older point 2^31/64 ticks above the newest is dropped."""
    await run_offset_jump(dut, OFFSET_DROP, 25e-6, 411)


@cocotb.test()
async def test_offset_drop_negative(dut):
    """An older point 2^31/64 ticks below the newest is dropped."""
    await run_offset_jump(dut, -OFFSET_DROP, -25e-6, 412)


@cocotb.test()
async def test_offset_drop_last_slot(dut):
    """The jumped point in the last table slot is dropped at the next point's fit."""
    # Seven points fill slots 0 to 6 after reset, so the jumped point lands in slot 7.
    await run_offset_jump(dut, OFFSET_DROP, 25e-6, 415, leading=TABLE_DEPTH - 1)


@cocotb.test()
async def test_offset_jump_alias(dut):
    """A point (2^32 + 2^31 + 5)/64 ticks above the next flushes the table both ways."""
    await run_offset_jump(dut, OFFSET_FAR + OFFSET_DROP + 5, 25e-6, 413)


@cocotb.test()
async def test_offset_jump_wrap(dut):
    """A point (2^33 + 5)/64 ticks above the next flushes the table both ways."""
    await run_offset_jump(dut, 2 * OFFSET_FAR + 5, -25e-6, 414)


# Outliers
async def run_outliers(dut, seed, errors, steps=None, count=9):
    bench = Bench(dut)
    await bench.start()
    scenario = Scenario(seed, 0x7000_0000_0000, noise=1.0)
    model = RegressModel()
    steps = steps or {}
    for k in range(count):
        point = scenario.point(k * TEN_SECONDS, bench.next_id(), error=errors.get(k, 0.0),
                               step=steps.get(k, 0.0))
        line = model.add(point)
        drops = int(dut.drop_count.value)
        _, fit = await bench.point_and_fit(point, scenario.arrival(point))
        suspect = model.suspect is point
        if int(dut.drop_count.value) != drops:
            bench.log.info("point %d: dropped event id %d", k, int(dut.drop_id.value))
        assert fit is not None, f"point {k}: no fit{' (newest point held as suspect)' if suspect else ''}"
        if line.rate is not None:
            check_fit(bench.log, fit, line, model, f"point {k}{' suspect' if suspect else ''} ")
    bench.log.info("LATENCY max=%d cycles over %d fits", max(bench.latencies), len(bench.latencies))


@cocotb.test()
async def test_outlier_old_point(dut):
    """An older point 40 ticks off is removed once four points are in."""
    await run_outliers(dut, 303, errors={1: 40.0})


@cocotb.test()
async def test_outlier_newest_point(dut):
    """A newest point 40 ticks off is held as a suspect, then discarded."""
    await run_outliers(dut, 304, errors={5: 40.0})


@cocotb.test()
async def test_outlier_step(dut):
    """A time step confirmed by the next point restarts the line on two points."""
    await run_outliers(dut, 305, errors={}, steps={k: 1000.0 for k in range(7, 11)}, count=11)


@cocotb.test()
async def test_outlier_full_table(dut):
    """A newest point 40 ticks off with eight points in the table gives the longest fit."""
    await run_outliers(dut, 306, errors={8: 40.0}, count=10)


@cocotb.test()
async def test_outlier_step_full_table(dut):
    """A time step confirmed by the next point with a full table."""
    await run_outliers(dut, 307, errors={}, steps={k: 1000.0 for k in range(8, 11)}, count=11)


@cocotb.test()
async def test_close_points(dut):
    """Two points in one 128-tick unit of x keep the last rate and fit only the offset."""
    bench = Bench(dut)
    await bench.start(epoch=11)
    scenario = Scenario(909, 0x0600_0000_0000, skew=-23e-6, noise=0.0)
    model = RegressModel()
    for k in range(3):
        point = scenario.point(k * TEN_SECONDS, bench.next_id())
        line = model.add(point)
        _, fit = await bench.point_and_fit(point, scenario.arrival(point))
        assert fit is not None, f"point {k}: no fit"
    previous = fit.rate
    assert previous != 0, "no rate fitted before the close points"

    # Start a new epoch with two points 40 ticks apart in one unit of x
    await bench.set_epoch(12)
    model.flush()
    elapsed = 3 * TEN_SECONDS
    while (scenario.point(elapsed).x >> X_UNIT_SHIFT) != (scenario.point(elapsed + 40).x >> X_UNIT_SHIFT):
        elapsed += 16
    for k, gap in enumerate((0, 40)):
        point = scenario.point(elapsed + gap, bench.next_id(), error=0.3 * k)
        line = model.add(point)
        drops = int(dut.drop_count.value)
        _, fit = await bench.point_and_fit(point, scenario.arrival(point))
        assert fit is not None, f"close point {k}: no fit"
        assert int(dut.drop_count.value) == drops, f"close point {k}: dropped"
        assert fit.points == k + 1, f"close point {k}: fit used {fit.points} points"
        assert fit.rate == previous, f"close point {k}: rate {fit.rate}, previous {previous}"
        error = abs(prediction_error(fit, line, previous / 2.0**RATE_FRAC, 0)) * TICK_NS
        bench.log.info("close point %d: n=%d rate kept, offset error %.3f ns", k, fit.points, error)
        assert error <= PRED_TOL_NS, f"close point {k}: offset off by {error:.3f} ns"

    # Fit a rate again once a point ten seconds later arrives
    point = scenario.point(elapsed + TEN_SECONDS, bench.next_id())
    line = model.add(point)
    _, fit = await bench.point_and_fit(point, scenario.arrival(point))
    assert fit is not None, "no fit after the close points"
    check_fit(bench.log, fit, line, model, "after close points ")


# Refit with no point left
# Lower AGE_LIMIT this many cycles after the suspect point arrives. The first
# pass has then summed all seven points (about 420 cycles) and the refit of
# the older six has not started (about 1,140 cycles).
REFIT_OLDER = 6
REFIT_AGE_DELAY = 800
REFIT_AGE_LIMIT = 1


@cocotb.test()
async def test_refit_all_aged(dut):
    """A lowered AGE_LIMIT leaves no point for the refit after a suspect newest point, so the fit is dropped."""
    bench = Bench(dut)
    await bench.start()
    scenario = Scenario(311, 0x7200_0000_0000, noise=1.0)
    model = RegressModel()
    previous = 0
    for k in range(REFIT_OLDER):
        point = scenario.point(k * TEN_SECONDS, bench.next_id())
        _, previous = await take_point(bench, scenario, model, point, previous, f"point {k} ")

    # Check that the model holds the newest point aside and that the lowered limit ages out the rest
    suspect = scenario.point(REFIT_OLDER * TEN_SECONDS, bench.next_id(), error=40.0)
    line = model.add(suspect)
    assert model.suspect is suspect and len(line.points) == REFIT_OLDER, \
        "premise: the newest point is a suspect"
    ages = [-p.dx(suspect) for p in line.points]
    assert min(ages) > REFIT_AGE_LIMIT * AGE_UNIT, f"premise: ages {ages} within the lowered limit"

    # Lower the limit while the fit runs
    fits = int(dut.fit_count.value)
    drops = int(dut.drop_count.value)
    await bench.set_local(scenario.arrival(suspect))
    arrival = await bench.send(suspect)
    await ClockCycles(dut.clk, REFIT_AGE_DELAY)
    dut.cfg_age_limit.value = REFIT_AGE_LIMIT
    await bench.settle()
    got_fit = int(dut.fit_count.value) - fits
    got_drop = int(dut.drop_count.value) - drops
    bench.log.info("AGE_LIMIT %d from %d cycles after the point: %d fit(s), %d drop event(s)",
                   REFIT_AGE_LIMIT, REFIT_AGE_DELAY, got_fit, got_drop)
    assert got_fit == 0, f"a fit of {int(dut.fit_points.value)} points was delivered"
    assert got_drop == 1, "no dropped event"
    assert int(dut.drop_epoch.value) == bench.epoch and int(dut.drop_id.value) == suspect.id, \
        "dropped event has the wrong epoch or id"
    latency = (int(dut.drop_local.value) - arrival) % LOCAL_MOD
    bench.log.info("drop latency %d cycles", latency)
    assert latency <= APPLY_DELAY, f"drop event {latency} cycles after the point"

    # Restore the limit: the older points are gone, and the suspect is let go at the next point
    dut.cfg_age_limit.value = AGE_DEFAULT
    for p in line.points:
        model.remove(p)
    point = scenario.point((REFIT_OLDER + 1) * TEN_SECONDS, bench.next_id())
    line, rate = await take_point(bench, scenario, model, point, previous, "next point ")
    assert len(line.points) == 1 and rate == previous, f"next fit n={len(line.points)} rate {rate}"


# Rate out of the field
async def run_rate_limit(dut, ppm, delivered):
    bench = Bench(dut)
    await bench.start()
    scenario = Scenario(404, 0x0000_0100_0000, skew=ppm * 1e-6, noise=0.0)
    model = RegressModel()
    first = scenario.point(0, bench.next_id())
    model.add(first)
    _, fit = await bench.point_and_fit(first, scenario.arrival(first))
    assert fit is not None and fit.points == 1
    second = scenario.point(TEN_SECONDS, bench.next_id())
    line = model.add(second)
    fits = int(dut.fit_count.value)
    drops = int(dut.drop_count.value)
    await bench.set_local(scenario.arrival(second))
    arrival = await bench.send(second)
    await bench.settle()
    got_fit = int(dut.fit_count.value) - fits
    got_drop = int(dut.drop_count.value) - drops
    bench.log.info("rate %+.1f ppm: %d fit(s), %d drop event(s)", ppm, got_fit, got_drop)
    if delivered:
        assert got_fit == 1 and got_drop == 0, "in-range rate not delivered"
        fit = Fit(dut)
        bench.check_timing(fit, arrival)
        check_fit(bench.log, fit, line, model, f"{ppm:+.0f} ppm ")
    else:
        assert got_fit == 0, f"fit with rate {signed(int(dut.fit_rate.value), RATE_W)} delivered"
        assert got_drop == 1, "no dropped event"
        assert int(dut.drop_epoch.value) == bench.epoch, "dropped event has the wrong epoch"
        assert int(dut.drop_id.value) == second.id, "dropped event has the wrong id"
        latency = (int(dut.drop_local.value) - arrival) % LOCAL_MOD
        bench.log.info("drop latency %d cycles", latency)
        assert latency <= APPLY_DELAY, f"drop event {latency} cycles after the point"


@cocotb.test()
async def test_rate_beyond_positive(dut):
    """+600 ppm is outside the 30-bit rate, so the fit is dropped."""
    await run_rate_limit(dut, 600.0, delivered=False)


@cocotb.test()
async def test_rate_beyond_negative(dut):
    """-600 ppm is outside the 30-bit rate, so the fit is dropped."""
    await run_rate_limit(dut, -600.0, delivered=False)


@cocotb.test()
async def test_rate_inside(dut):
    """+480 ppm still fits the rate field and is delivered exactly."""
    await run_rate_limit(dut, 480.0, delivered=True)


# Restart and flush
@cocotb.test()
async def test_point_during_fit(dut):
    """A point 500 cycles into a fit restarts it, and only the newest fit comes out."""
    bench = Bench(dut)
    await bench.start()
    scenario = Scenario(505, 0x2222_0000_0000, noise=1.0)
    model = RegressModel()
    for k in range(3):
        point = scenario.point(k * TEN_SECONDS, bench.next_id())
        model.add(point)
        _, fit = await bench.point_and_fit(point, scenario.arrival(point))
        assert fit is not None
    for gap in (500, 200, 1):
        first = scenario.point((k + 1) * TEN_SECONDS, bench.next_id())
        second = scenario.point((k + 1) * TEN_SECONDS + 1000, bench.next_id())
        k += 1
        model.add(first)
        line = model.add(second)
        fits = int(dut.fit_count.value)
        await bench.set_local(scenario.arrival(first))
        await bench.send(first)
        if gap > 1:
            await ClockCycles(dut.clk, gap - 1)
            await FallingEdge(dut.clk)
        arrival = await bench.send(second)
        await bench.settle()
        got = int(dut.fit_count.value) - fits
        bench.log.info("second point %d cycles after the first: %d fit(s)", gap, got)
        assert got == 1, f"{got} fits for two points {gap} cycles apart"
        fit = Fit(dut)
        assert fit.id == second.id, f"fit of point id {fit.id}, newest is {second.id}"
        bench.check_timing(fit, arrival)
        check_fit(bench.log, fit, line, model, f"gap {gap} ")


@cocotb.test()
async def test_flush_during_fit(dut):
    """An epoch change during a fit abandons it and empties the table."""
    bench = Bench(dut)
    await bench.start(epoch=7)
    scenario = Scenario(606, 0x3333_0000_0000, noise=1.0)
    model = RegressModel()
    for k in range(4):
        point = scenario.point(k * TEN_SECONDS, bench.next_id())
        model.add(point)
        await bench.point_and_fit(point, scenario.arrival(point))
    previous = Fit(dut).rate
    point = scenario.point(4 * TEN_SECONDS, bench.next_id())
    fits = int(dut.fit_count.value)
    drops = int(dut.drop_count.value)
    await bench.set_local(scenario.arrival(point))
    await bench.send(point)
    await ClockCycles(dut.clk, 300)
    await bench.set_epoch(8)
    await bench.settle()
    assert int(dut.fit_count.value) == fits, "abandoned fit was delivered"
    assert int(dut.drop_count.value) == drops, "abandoned fit raised a dropped event"
    assert int(dut.table_points.value) == 0, f"table holds {int(dut.table_points.value)} after flush"

    # Start the new epoch with one point
    model.flush()
    point = scenario.point(5 * TEN_SECONDS, bench.next_id())
    line = model.add(point)
    _, fit = await bench.point_and_fit(point, scenario.arrival(point))
    assert fit is not None and fit.points == 1 and fit.epoch == 8, "no one-point fit in the new epoch"
    assert int(dut.table_points.value) == 1
    assert fit.rate == previous, f"one-point rate {fit.rate}, previous fit had {previous}"
    error = abs(prediction_error(fit, line, previous / 2.0**RATE_FRAC, 0)) * TICK_NS
    assert error <= PRED_TOL_NS, f"one-point offset off by {error:.3f} ns"


@cocotb.test()
async def test_flush_after_fit(dut):
    """An epoch change right after a fit empties the table and delivers nothing more."""
    bench = Bench(dut)
    await bench.start(epoch=3)
    scenario = Scenario(707, 0x4444_0000_0000, noise=1.0)
    model = RegressModel()
    for k in range(3):
        point = scenario.point(k * TEN_SECONDS, bench.next_id())
        model.add(point)
        fits = int(dut.fit_count.value)
        await bench.set_local(scenario.arrival(point))
        await bench.send(point)
        for _ in range(APPLY_DELAY):
            await FallingEdge(dut.clk)
            if int(dut.fit_count.value) != fits:
                break
        assert int(dut.fit_count.value) == fits + 1, f"point {k}: no fit"
    # Change the epoch in the cycle after the fit
    await bench.set_epoch(4)
    await bench.settle()
    assert int(dut.fit_count.value) == fits + 1, "a fit followed the flush"
    assert int(dut.table_points.value) == 0, f"table holds {int(dut.table_points.value)} after flush"

    # Change the epoch in the same cycle as a point of the new epoch
    point = scenario.point(3 * TEN_SECONDS, bench.next_id())
    await bench.set_local(scenario.arrival(point))
    arrival = await bench.send(point, epoch=5, with_epoch=5)
    await bench.settle()
    assert int(dut.fit_count.value) == fits + 2, "point in the flush cycle gave no fit"
    fit = Fit(dut)
    bench.check_timing(fit, arrival)
    assert fit.epoch == 5 and fit.points == 1, f"fit epoch {fit.epoch} n={fit.points}"
    assert int(dut.table_points.value) == 1


@cocotb.test()
async def test_stale_epoch_point(dut):
    """A point of an old epoch is never counted and never disturbs a running fit."""
    bench = Bench(dut)
    await bench.start(epoch=9)
    scenario = Scenario(808, 0x5555_0000_0000, noise=1.0)
    model = RegressModel()
    for k in range(3):
        point = scenario.point(k * TEN_SECONDS, bench.next_id())
        model.add(point)
        await bench.point_and_fit(point, scenario.arrival(point))
    assert int(dut.table_points.value) == 3

    # Send a stale point alone
    stale = scenario.point(3 * TEN_SECONDS, bench.next_id())
    fits = int(dut.fit_count.value)
    drops = int(dut.drop_count.value)
    await bench.set_local(scenario.arrival(stale))
    await bench.send(stale, epoch=8)
    await bench.settle()
    assert int(dut.table_points.value) == 3, "stale point was counted"
    assert int(dut.fit_count.value) == fits, "stale point gave a fit"
    assert int(dut.drop_count.value) == drops, "stale point gave a dropped event"

    # Send a stale point during a fit
    point = scenario.point(4 * TEN_SECONDS, bench.next_id())
    line = model.add(point)
    await bench.set_local(scenario.arrival(point))
    arrival = await bench.send(point)
    await ClockCycles(dut.clk, 400)
    await FallingEdge(dut.clk)
    await bench.send(scenario.point(4 * TEN_SECONDS + 500, bench.next_id()), epoch=10)
    await bench.settle()
    assert int(dut.table_points.value) == 4, f"table holds {int(dut.table_points.value)}, expected 4"
    assert int(dut.fit_count.value) == fits + 1, "running fit lost or repeated"
    fit = Fit(dut)
    assert fit.id == point.id, "fit is not of the current point"
    bench.check_timing(fit, arrival)
    check_fit(bench.log, fit, line, model, "stale during fit ")
