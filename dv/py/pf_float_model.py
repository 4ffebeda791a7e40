from dataclasses import dataclass

import numpy as np

FFE_GAIN = 2.0 ** (10 - 8)  # multiplier 1.0 is 2**10, accumulator shifted by 8
QUARTER = np.pi / 2

FORMATS = ("bpsk", "qpsk", "8qam", "16qam")
HALF_TURN = ("bpsk", "8qam")
FORMAT_CODE = {fmt: code for code, fmt in enumerate(FORMATS)}
RINGS = {"bpsk": [1], "qpsk": [2], "8qam": [2, 10], "16qam": [2, 10, 18]}  # units of level^2
MOMENT = {"bpsk": 1.0, "qpsk": 2.0, "8qam": 52 / 6, "16qam": 13.2}        # E|a|^4 / E|a|^2 over level^2

INNER_PAIR = 8  # |v|^2 bound of two DP-8-QAM inner points over level^4, twice their own
RING_BOUNDS = (6, 14)  # DP-16-QAM |y|^2 bounds over level^2 of the inner and the outer ring
QAM8_HELD_BLOCKS = 64  # DP-8-QAM estimate held at zero over the first blocks
TIE_MARGIN = 0.5  # a window is ambiguous when its partner is within this fraction of its best
PAIR_A, PAIR_B = 1, 2  # DP-8-QAM outer pairs (3L, L), (-3L, -L) and (3L, -L), (-3L, L)
TWIN_INNER = 6  # most inner decisions of a window at its best test phase for the twin rule

HUNT, VERIFY, LOCKED = range(3)
MAX_UPDATES = 4095  # the count of updates formed saturates here


@dataclass
class Settings:
    format: str = "qpsk"
    syms: int = 32              # P
    taps: int = 11
    phases: int = 16
    adapt_syms: int = 4         # S
    sub_syms: int = 8
    update_periods: int = 6     # M in D = M*groups, 8-cycle periods
    groups: int = 4
    upd_log2: int = 4
    mu_cma: float = 4
    mu_dd: float = 3
    mu_cma_half: bool = False   # step 1.5 * 2^-mu_cma
    mu_dd_half: bool = False
    adapt_en: bool = True
    cma_periods: int = 16
    cma_radius: float = 128.0
    sym_level: float = 128.0
    foe_alpha: int = 10
    foe_en: bool = True
    pilot_period: int = 0
    rde: bool = False

    @property
    def delay(self):
        return self.update_periods * self.groups

    @property
    def period(self):
        return 1 << self.upd_log2

    @property
    def centre(self):
        return (self.taps - 1) // 2

    @property
    def symmetry(self):
        """Rotation angle that maps the constellation onto itself."""
        return 2 * QUARTER if self.format in HALF_TURN else QUARTER

    @property
    def power(self):
        return 2 if self.format == "bpsk" else 4

    @property
    def lag(self):
        """Output symbol k of block n is ingress symbol n*P + k - lag."""
        return self.centre // 2


def cma_radius(fmt, level):
    return MOMENT[fmt] * level ** 2 / 256


# DECISIONS AND METRICS
def decide(r, fmt, level):
    def two(x):
        return np.where(x >= 0, level, -level)

    def four(x):
        magnitude = np.where(np.abs(x) > 2 * level, 3 * level, level)
        return np.where(x >= 0, magnitude, -magnitude)
    if fmt == "bpsk":
        return two(r.real) + 0j
    if fmt == "qpsk":
        return two(r.real) + 1j * two(r.imag)
    if fmt == "8qam":
        return four(r.real) + 1j * two(r.imag)
    return four(r.real) + 1j * four(r.imag)


def metrics(s, fmt, level):
    """Max-log metrics in units of 4L/sigma^2, bits in output order, last axis."""
    x, y = s.real, s.imag

    def g0(v):
        return np.where(np.abs(v) <= 2 * level, v, 2 * (v - np.sign(v) * level))

    def g1(v):
        return 2 * level - np.abs(v)
    columns = {"bpsk": [x], "qpsk": [x, y], "8qam": [g0(x), g1(x), y], "16qam": [g0(x), g1(x), g0(y), g1(y)]}
    return np.stack(columns[fmt], axis=-1)


def quadrant(z):
    return np.where(z.real >= 0, np.where(z.imag >= 0, 0, 3), np.where(z.imag >= 0, 1, 2))


def sector(z, fmt):
    """Pilot detection sector: the quadrant, or 0 and 2 by the sign of re for the half-turn formats."""
    if fmt in HALF_TURN:
        return np.where(z.real >= 0, 0, 2)
    return quadrant(z)


def step(cfg, radial):
    """Tap step of the CMA and radius-directed errors, or of the decision-directed one."""
    mu, half = (cfg.mu_cma, cfg.mu_cma_half) if radial else (cfg.mu_dd, cfg.mu_dd_half)
    return (1.5 if half else 1.0) * 2.0 ** -mu


def pair_flags(d, fmt, level):
    """Outer pairs of DP-8-QAM decisions, PAIR_A or PAIR_B, and 0 for every other point."""
    if fmt != "8qam":
        return np.zeros(d.shape, int)
    outer = np.abs(d.real) > 2 * level
    same_sign = (d.real < 0) == (d.imag < 0)
    return np.where(outer, np.where(same_sign, PAIR_A, PAIR_B), 0)


def twin_near(phases):
    """Test phases from a test phase to the nearer of the two around its twin."""
    return 13 * phases // 64


def twin_step(phases):
    """Least step towards the image at which the twin lies nearer u than the best test phase."""
    return 13 * phases // 128 + 1


def unwrap_step(u, window, fmt, phases, pairs=None, inner=None):
    """Unwrapped test phase after one window, modulo 4*phases, with the window's pair flags and
    inner decision counts at each test phase (None for a window without them)."""
    best = int(np.argmin(window))
    partner = (best + phases // 2) % phases
    ambiguous = window[partner] - window[best] <= window[best] * TIE_MARGIN
    # DP-8-QAM inner points also fit a quarter turn away, so an ambiguous window steps to the
    # nearer of the pair
    span = phases // 2 if fmt == "8qam" and ambiguous else phases
    delta = (best - u) % span
    if delta >= span // 2:
        delta -= span

    # One DP-8-QAM outer pair with few inner points fits as well at its image, 2*atan(1/3) away.
    # When the twin of the best test phase lies nearer u, the window steps to the better of the
    # two test phases around the twin, and holds u rather than step past it.
    flags = 0 if pairs is None else pairs[best]
    few_inner = inner is None or inner[best] <= TWIN_INNER
    if fmt == "8qam" and not ambiguous and flags in (PAIR_A, PAIR_B) and few_inner:
        side = 1 if flags == PAIR_B else -1
        near = twin_near(phases)
        t1 = (best - side * near) % phases
        t2 = (best - side * (near + 1)) % phases
        twin = near + 1 if window[t2] < window[t1] else near
        if side * delta >= twin_step(phases):
            delta = delta - side * twin if side * delta >= twin else 0
    return (u + delta) % (4 * phases)


def ring_radius(m, fmt, level):
    """Radius of the ring nearest to m = |y|^2/256, the smaller one on a tie."""
    radii = np.array(RINGS[fmt]) * level ** 2 / 256
    nearest = np.argmin(np.abs(m[..., None] - radii), axis=-1)
    return radii[nearest]


# PILOT LOCK
class PilotLock:
    def __init__(self, period):
        self.period = period
        self.count = 0
        self.events = []
        self.enter_hunt()

    def enter_hunt(self):
        self.state = HUNT
        self.hunt_count = 0
        self.score = [0] * self.period
        self.pair = [None] * self.period
        self.swap = False
        self.rotation = [0, 0]
        self.candidate = [None, None]
        self.bad = 0
        self.recorded = False

    def lane(self, s_x, s_y, q):
        """Returns (w_x, w_y, removed) for one lane, and steps the state machine."""
        pos = self.count % self.period
        self.count += 1
        state = self.state
        if state == HUNT:
            self.hunt(pos, q)
            return s_x, s_y, False
        if state == VERIFY:
            self.verify(pos, q)
            return s_x, s_y, False

        streams = (s_y, s_x) if self.swap else (s_x, s_y)
        output = [w * (-1j) ** r for w, r in zip(streams, self.rotation)]
        first, second = self.pilot, (self.pilot + 1) % self.period
        if pos == first or pos == second:
            self.locked(pos, q[::-1] if self.swap else q)
            return output[0], output[1], True
        return output[0], output[1], False

    def hunt(self, pos, q):
        if self.hunt_count < self.period:
            self.score[pos] = 0
        elif q == self.pair[pos]:
            self.score[pos] = min(self.score[pos] + 1, 15)
        else:
            self.score[pos] = 0
        self.pair[pos] = q
        self.hunt_count += 1
        if self.score[pos] == 8:
            # The second pilot reaches the score first when the hunt began on it
            before = (pos - 1) % self.period
            self.pilot = before if self.score[before] >= 7 else pos
            self.state = VERIFY
            self.recorded = False

    def verify(self, pos, q):
        if pos == self.pilot:
            self.a0 = q
            self.recorded = True
        elif pos == (self.pilot + 1) % self.period and self.recorded:
            relative = ((q[0] - self.a0[0]) % 4, (q[1] - self.a0[1]) % 4)
            if relative not in ((0, 2), (2, 0)):
                self.enter_hunt()
                return
            self.swap = relative == (2, 0)
            self.rotation = [self.a0[1], self.a0[0]] if self.swap else list(self.a0)
            self.state = LOCKED
            self.recorded = False
            self.events.append(("acquired", self.count - 1))

    def locked(self, pos, q):
        if pos == self.pilot:
            self.a0 = q
            self.recorded = True
            return
        if not self.recorded:
            return
        self.recorded = False
        good = (q[0] - self.a0[0]) % 4 == 0 and (q[1] - self.a0[1]) % 4 == 2
        if not good:
            self.bad += 1
            if self.bad == 4:
                self.events.append(("lost", self.count - 1))
                self.enter_hunt()
            return
        self.bad = 0
        for stream in range(2):
            if self.a0[stream] == self.rotation[stream]:
                self.candidate[stream] = None
            elif self.candidate[stream] == self.a0[stream]:
                self.rotation[stream] = self.a0[stream]
                self.candidate[stream] = None
                self.events.append(("slip", self.count - 1))
            else:
                self.candidate[stream] = self.a0[stream]


# RECEIVER
class Receiver:
    def __init__(self, settings):
        cfg = self.cfg = settings
        if cfg.format not in FORMATS:
            raise ValueError(f"unknown format {cfg.format}")
        if cfg.groups < 1:
            raise ValueError("a context without groups processes no blocks")
        self.taps = np.zeros((2, 2, cfg.taps), complex)
        self.taps[0, 0, cfg.centre] = self.taps[1, 1, cfg.centre] = 1.0
        self.tail = np.zeros((2, cfg.taps - 1), complex)
        self.gradient = np.zeros_like(self.taps)
        self.updates = 0            # formed in this generation, saturating at MAX_UPDATES
        self.mode = "cma"           # of the period of the last block
        self.pending = {}           # target block: (delta, freq, frame)
        self.frame = (False, 0)     # (locked, qp) of the last applied record
        self.applied_frequency = 0.0
        self.derotation = 0.0
        self.estimate = 0.0
        self.block_index = 0
        self.last_output = np.zeros(2, complex)
        self.foe_average = 0.0
        self.carrier = 0.0
        test = (np.arange(cfg.phases) - cfg.phases // 2) * cfg.symmetry / cfg.phases
        self.test_phasors = np.exp(-1j * test)
        self.previous_distance = np.zeros((2, cfg.phases))
        self.previous_pairs = np.zeros((2, cfg.phases), int)
        self.previous_inner = np.zeros((2, cfg.phases), int)
        self.unwrap = np.full(2, cfg.phases // 2)
        self.adapted = np.arange(cfg.adapt_syms) * cfg.syms // cfg.adapt_syms
        self.lock = PilotLock(cfg.pilot_period) if cfg.pilot_period else None

    def ffe(self, samples):
        cfg = self.cfg
        extended = np.concatenate([self.tail, samples], axis=1)
        self.tail = extended[:, -(cfg.taps - 1):]
        windows = np.lib.stride_tricks.sliding_window_view(extended, cfg.taps, axis=1)
        windows = windows[:, cfg.centre % 2::2][:, :cfg.syms]     # (input, symbol, tap)
        return FFE_GAIN * np.einsum("oit,ikt->ok", self.taps, windows), windows

    def pilot_pairs(self):
        """Lanes whose pair holds a pilot, by the frame state of the last applied record."""
        cfg = self.cfg
        locked, qp = self.frame
        if not locked or not cfg.pilot_period:
            return np.zeros(cfg.syms, bool)
        position = self.block_index * cfg.syms + np.arange(cfg.syms)
        return (position - qp) % cfg.pilot_period < 3

    def foe(self, y):
        cfg = self.cfg
        previous = np.concatenate([self.last_output[:, None], y[:, :-1]], axis=1)
        self.last_output = y[:, -1].copy()
        v = y * np.conj(previous)
        kept = ~self.pilot_pairs()
        if cfg.format == "bpsk":
            # Summed over the outputs before the square, v no longer depends on how a unitary
            # filter mixes the two streams, so a CMA output that mixes them keeps the tone.
            statistic = np.sum(np.where(kept, np.sum(v, axis=0) ** 2, 0))
        elif cfg.format == "8qam":
            # Only pairs of inner points have a common fourth power, so the outer ring is left out
            inner = np.abs(v) ** 2 < INNER_PAIR * cfg.sym_level ** 4
            statistic = np.sum(np.where(inner & kept, v ** 4, 0))
        elif cfg.format == "16qam":
            # Inner and outer ring points sit at odd multiples of 45 degrees, so their pairs share
            # one fourth power. Pairs with a middle-ring point are left out.
            def ring_kept(symbols):
                magnitude = np.abs(symbols) ** 2 / cfg.sym_level ** 2
                return (magnitude < RING_BOUNDS[0]) | (magnitude >= RING_BOUNDS[1])
            statistic = np.sum(np.where(ring_kept(y) & ring_kept(previous) & kept, v ** 4, 0))
        else:
            statistic = np.sum(np.where(kept, v ** cfg.power, 0))

        self.pilot_masked = self.frame[0] and bool(cfg.pilot_period)
        self.statistic = statistic
        self.foe_average += (statistic - self.foe_average) / 2 ** cfg.foe_alpha
        self.estimate = np.angle(self.foe_average) / cfg.power
        # Hold DP-8-QAM at zero while its angle still swings from block to block
        if cfg.format == "8qam" and self.block_index < QAM8_HELD_BLOCKS:
            self.estimate = 0.0

        # The block is turned by the frequency of the last applied record, not by its own estimate
        frequency = self.derotation = self.applied_frequency if cfg.foe_en else 0.0
        phase = self.carrier + frequency * np.arange(1, cfg.syms + 1)
        self.carrier = np.angle(np.exp(1j * (self.carrier + cfg.syms * frequency)))
        return y * np.exp(-1j * phase), phase

    def bps(self, z):
        cfg = self.cfg
        steps = 4 * cfg.phases
        trial = z[:, :, None] * self.test_phasors                  # (pol, symbol, phase)
        decisions = decide(trial, cfg.format, cfg.sym_level)
        distance = np.abs(trial - decisions) ** 2
        subs = distance.reshape(2, -1, cfg.sub_syms, cfg.phases).sum(axis=2)
        sums = np.concatenate([self.previous_distance[:, None], subs], axis=1)
        sums = sums[:, :-1] + sums[:, 1:]
        self.previous_distance = subs[:, -1]

        flags = pair_flags(decisions, cfg.format, cfg.sym_level)
        sub_pairs = np.bitwise_or.reduce(flags.reshape(2, -1, cfg.sub_syms, cfg.phases), axis=2)
        pairs = np.concatenate([self.previous_pairs[:, None], sub_pairs], axis=1)
        pairs = pairs[:, :-1] | pairs[:, 1:]
        self.previous_pairs = sub_pairs[:, -1]

        inner_decisions = np.abs(decisions.real) == cfg.sym_level
        sub_inner = inner_decisions.reshape(2, -1, cfg.sub_syms, cfg.phases).sum(axis=2)
        inner = np.concatenate([self.previous_inner[:, None], sub_inner], axis=1)
        inner = inner[:, :-1] + inner[:, 1:]
        self.previous_inner = sub_inner[:, -1]

        angle = np.empty(z.shape)
        for pol in range(2):
            for j, window in enumerate(sums[pol]):
                self.unwrap[pol] = unwrap_step(self.unwrap[pol], window, cfg.format, cfg.phases, pairs[pol, j],
                                               inner[pol, j])
                unwrapped = (self.unwrap[pol] - cfg.phases // 2) % steps
                angle[pol, j * cfg.sub_syms:(j + 1) * cfg.sub_syms] = unwrapped * cfg.symmetry / cfg.phases
        return z * np.exp(-1j * angle), angle

    def period_mode(self):
        """Mode of a period that starts now, from the updates formed so far and this block's settings."""
        if self.updates < self.cfg.cma_periods:
            return "cma"
        return "rde" if self.cfg.rde else "dd"

    def adapt(self, y, s, theta, windows):
        cfg = self.cfg
        k = self.adapted
        cma = self.mode == "cma"
        # DP-BPSK keeps the orthogonality constraint in every mode
        constrained = cma or cfg.format == "bpsk"
        if cma:
            error = np.zeros((2, k.size), complex)
            error[0] = y[0, k] * (cfg.cma_radius - np.abs(y[0, k]) ** 2 / 256) / 64
        elif self.mode == "rde":
            m = np.abs(y[:, k]) ** 2 / 256
            error = y[:, k] * (ring_radius(m, cfg.format, cfg.sym_level) - m) / 64
        else:
            error = (decide(s[:, k], cfg.format, cfg.sym_level) - s[:, k]) * np.exp(1j * theta[:, k])
        if constrained:
            error[1] = 0
        self.gradient += np.einsum("os,ist->oit", error, np.conj(windows[:, k]))

        n = self.block_index
        if (n + 1) % cfg.period:
            return None
        delta = np.zeros_like(self.taps)
        if cfg.adapt_en:
            self.updates = min(self.updates + 1, MAX_UPDATES)
            delta = self.gradient * step(cfg, self.mode != "dd") * 2.0 ** -20
            if constrained:
                delta[1, 1] = np.conj(delta[0, 0, ::-1])
                delta[1, 0] = -np.conj(delta[0, 1, ::-1])
        self.gradient = np.zeros_like(self.taps)
        return delta

    def block(self, samples):
        """One ingress block (2, 2P) in ADC units. Returns the lanes of its output."""
        cfg = self.cfg
        n = self.block_index
        if n in self.pending:
            delta, self.applied_frequency, self.frame = self.pending.pop(n)
            self.taps += delta
        # A commit of rde or cma_periods that lands mid-period takes effect at the next period
        if n % cfg.period == 0:
            self.mode = self.period_mode()

        y, windows = self.ffe(samples)
        z, phi = self.foe(y)
        s, bps_angle = self.bps(z)
        theta = phi + bps_angle
        delta = self.adapt(y, s, theta, windows)

        output = s.copy()
        removed = np.zeros(cfg.syms, bool)
        locked = np.zeros(cfg.syms, bool)
        if self.lock:
            quadrants = sector(s, cfg.format).T.tolist()
            for k in range(cfg.syms):
                output[0, k], output[1, k], removed[k] = self.lock.lane(s[0, k], s[1, k], tuple(quadrants[k]))
                locked[k] = self.lock.state == LOCKED

        # Every period end leaves a record with the frame state after the block's last lane
        if delta is not None:
            state = self.lock is not None and self.lock.state == LOCKED
            frame = (state, getattr(self.lock, "pilot", 0))
            self.pending[n + cfg.delay] = (delta, self.estimate, frame)
        self.block_index += 1
        return {"y": y, "s": s, "output": output, "removed": removed, "locked": locked,
                "metrics": metrics(output, cfg.format, cfg.sym_level), "cma": self.mode == "cma",
                "frequency": self.estimate, "derotation": self.derotation,
                "statistic": self.statistic, "average": self.foe_average, "pilot_masked": self.pilot_masked}
