"""Register model of the control block, from the interface specification."""

from dataclasses import dataclass, field
from fractions import Fraction
from math import gcd

NUM_STREAMS = 8
NUM_PORTS = 2
EAXC_ENTRIES = 16
COEF_SETS = 8
TAPS_MAX = 48
STREAM_COUNTERS = 16
GLOBAL_COUNTERS = 2
PORT_COUNTERS = 7
COUNTER_MASK = (1 << 48) - 1

BLOCK_ID = 0x42424A14
PERIOD_RESET = 4_915_200
PERIOD_MIN = 1024
LATE_MIN = 2048
D_ALIGN = 64
RATE_BUDGET = 1
TIME_HALF = 1 << 39

# Global registers
ID = 0x0000
FRAME_PERIOD = 0x0004
FRAME_LOAD = 0x0008
FRAME_NOW = 0x000C
TOD_SEC_LO = 0x0010
TOD_SEC_HI = 0x0014
TOD_NSEC = 0x0018
STATUS = 0x001C
FREE_CELLS = 0x0020
HIGH_WATER = 0x0024
IRQ_STATUS = 0x0028
IRQ_ENABLE = 0x002C
STREAM_STOPPED = 0x0030
ECC_LOG = 0x0034
ECC_INJECT = 0x0038
ECC_STATUS = 0x003C
REASSEMBLY = 0x0040
REASSEMBLY_TIMEOUT = 0x0044
GLOBAL_RO = (ID, FRAME_NOW, TOD_SEC_LO, TOD_SEC_HI, TOD_NSEC, STATUS, FREE_CELLS, STREAM_STOPPED)

# Stream registers
CFG = 0x00
EARLY_LIMIT = 0x04
LATE_LIMIT = 0x08
TIMING_ADVANCE = 0x0C
ARM_FRAME = 0x10
GAIN = 0x14
ENABLE = 0x18
SSTATUS = 0x1C
PENDING_CFG = 0x20
PENDING_GAIN = 0x24
SWITCH = 0x28
STREAM_OFFSETS = tuple(range(0, SWITCH + 4, 4))

# Stream STATUS and SWITCH bits
STATUS_SWITCH_DONE = 1 << 3
STATUS_SWITCH_CANCELLED = 1 << 4
SWITCH_ARM = 1 << 31

# Interrupt bits
IRQ_RADIO_RESET = 0
IRQ_ALIGN_ERROR = 1
IRQ_ARM_MISSED = 2
IRQ_NO_CELL = 3
IRQ_SATURATION = 4
IRQ_LAST_GUARD = 5
IRQ_UNCORRECTABLE = 6
IRQ_CORRECTED = 7
IRQ_SWITCH_DONE = 8
IRQ_REASSEMBLY_DROP = 9
IRQ_MASK = 0x3FF

# Counters
COUNT_ZERO = 7
COUNT_DISCARD = 8
COUNT_LAST_GUARD = 9
COUNT_SATURATED = 10
COUNT_ALIGN_ERROR = 11
COUNT_ECC_ZEROED = 12
COUNT_REASSEMBLED = 13
COUNT_FRAGMENTS_DROPPED = 14
COUNT_ENTRIES_DROPPED = 15
CORRECTED = 0x2900
UNCORRECTABLE = 0x2908
OUTCOME_NO_CELL = 5

CYCLES_PER_SAMPLE = {0: 4, 1: 8, 2: 16}

# Payload protection
CODE_BITS = 137
MAX_FRAME_CELLS = 24
LOG_VALID = 1 << 31
INJECT_ARM = 1 << 31
INJECT_FIELDS = (1 << 25) - 1
STATUS_INJECTED = 1
STATUS_MISSED = 2

# Fragment reassembly
TIMEOUT_RESET = 49_152
TIMEOUT_MIN = 1024
REASM_DONE = 1
REASM_FRAGMENT_DROP = 2
REASM_ENTRY_DROP = 3
REASM_COUNTER = {REASM_DONE: COUNT_REASSEMBLED, REASM_FRAGMENT_DROP: COUNT_FRAGMENTS_DROPPED,
                 REASM_ENTRY_DROP: COUNT_ENTRIES_DROPPED}


def log_word(syndrome, word, row, group):
    return syndrome | word << 9 | row << 11 | group << 23


def inject_word(bit_a=0, bit_b=0, double=0, word=0, cell=0, port=0, arm=0):
    return (bit_a | bit_b << 8 | double << 16 | word << 17 | cell << 19 | port << 24
            | arm << 31)


def eaxc_addr(port, entry):
    return 0x0100 + 0x40 * port + 4 * entry


def taps_addr(coef_set):
    return 0x0200 + 4 * coef_set


def coef_addr(coef_set, tap):
    return 0x1000 + 0x100 * coef_set + 4 * tap


def stream_addr(stream, offset):
    return 0x0400 + 0x40 * stream + offset


def stream_counter_addr(stream, counter):
    return 0x2000 + 0x100 * stream + 8 * counter


def port_counter_addr(port, counter):
    return 0x2800 + 0x40 * port + 8 * counter


@dataclass
class StreamConfig:
    rate: int = 0
    packing: int = 0
    interp: int = 1
    decim: int = 1
    coef_set: int = 0
    phase: int = 0
    delay_drop: int = 0
    early_limit: int = 0
    late_limit: int = 0
    timing_advance: int = 0
    arm_frame: int = 0
    gain: int = 0x20000

    def cfg_word(self):
        return (self.rate | self.packing << 2 | self.interp << 4 | self.decim << 8
                | self.coef_set << 12 | self.delay_drop << 16 | self.phase << 24)

    def set_cfg_word(self, word):
        self.rate = word & 3
        self.packing = (word >> 2) & 3
        self.interp = (word >> 4) & 15
        self.decim = (word >> 8) & 15
        self.coef_set = (word >> 12) & 7
        self.delay_drop = (word >> 16) & 63
        self.phase = (word >> 24) & 7

    def packed(self):
        """The stream_cfg_t bit pattern, first field highest."""
        fields = [(self.rate, 2), (self.packing, 2), (self.interp, 4), (self.decim, 4),
                  (self.coef_set, 3), (self.phase, 3), (self.delay_drop, 6),
                  (self.early_limit, 24), (self.late_limit, 24), (self.timing_advance, 24),
                  (self.arm_frame, 16), (self.gain, 18)]
        value = 0
        for item, width in fields:
            value = (value << width) | (item & ((1 << width) - 1))
        return value


STREAM_CFG_W = 130


@dataclass
class PendingConfig:
    """The values a switch puts in place: rate, L, M, coefficient set, phase and gain."""
    rate: int = 0
    interp: int = 1
    decim: int = 1
    coef_set: int = 0
    phase: int = 0
    gain: int = 0x20000

    def word(self):
        return (self.rate | self.interp << 4 | self.decim << 8 | self.coef_set << 12
                | self.phase << 24)

    def set_word(self, word):
        self.rate = word & 3
        self.interp = (word >> 4) & 15
        self.decim = (word >> 8) & 15
        self.coef_set = (word >> 12) & 7
        self.phase = (word >> 24) & 7

    def packed(self):
        """The switch_cfg_t bit pattern, first field highest."""
        return (self.rate << 32 | self.interp << 28 | self.decim << 24 | self.coef_set << 21
                | self.phase << 18 | self.gain)


SWITCH_CFG_W = 34


def frame_distance(frame, frame_now):
    """(frame - FRAME_NOW) mod 2^16 as a signed 16-bit number."""
    return (frame - frame_now + 0x8000) % 0x10000 - 0x8000


def block_rate(rate, decim):
    return Fraction(1, CYCLES_PER_SAMPLE[rate] * decim)


def largest_rate(cfg, pending):
    """Largest of the old, new and junction block rates of a switch."""
    old = block_rate(cfg.rate, cfg.decim)
    new = block_rate(pending.rate, pending.decim)
    junction = Fraction(cfg.interp, cfg.decim * CYCLES_PER_SAMPLE[cfg.rate] * pending.interp)
    return max(old, new, junction)


@dataclass
class Environment:
    """What the rest of the chip shows the register block."""
    stopped: list = field(default_factory=lambda: [True] * NUM_STREAMS)
    starting: list = field(default_factory=lambda: [False] * NUM_STREAMS)
    frame_now: int = 0xFFFF
    tod_sec: int = 0
    tod_nsec: int = 0
    free_cells: int = 8192
    high_water: int = 0
    update_busy: bool = False
    radio_in_reset: bool = False
    epoch: int = 0
    epoch_period: int = PERIOD_RESET
    time_now: int = 0


class CsrModel:
    def __init__(self, env):
        self.env = env
        self.reset()

    def reset(self):
        self.period = PERIOD_RESET
        self.frame_load = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.busy = False
        self.update_pending = False
        self.eaxc = [[0] * EAXC_ENTRIES for _ in range(NUM_PORTS)]
        self.taps = [0] * COEF_SETS
        self.coef = [[0] * TAPS_MAX for _ in range(COEF_SETS)]
        self.cfg = [StreamConfig() for _ in range(NUM_STREAMS)]
        self.enable = [False] * NUM_STREAMS
        self.align_error = [False] * NUM_STREAMS
        self.arm_missed = [False] * NUM_STREAMS
        self.stream_count = [[0] * STREAM_COUNTERS for _ in range(NUM_STREAMS)]
        self.port_count = [[0] * PORT_COUNTERS for _ in range(NUM_PORTS)]
        self.latch = None
        self.tod_high = None
        self.tod_nsec = None
        self.global_count = [0] * GLOBAL_COUNTERS
        self.log = 0
        self.inject = 0
        self.taken = False
        self.ecc_status = 0
        self.pending = [PendingConfig() for _ in range(NUM_STREAMS)]
        self.switch_frame = [0] * NUM_STREAMS
        self.switch_armed = [False] * NUM_STREAMS
        self.switch_done = [False] * NUM_STREAMS
        self.switch_cancelled = [False] * NUM_STREAMS
        self.started = [False] * NUM_STREAMS
        self.reassembly = 0
        self.timeout = TIMEOUT_RESET

    # Stream state

    def not_stopped(self, stream):
        return self.enable[stream] or self.env.starting[stream] or not self.env.stopped[stream]

    def stopped(self, stream):
        return not self.not_stopped(stream)

    def any_not_stopped(self):
        return any(self.not_stopped(s) for s in range(NUM_STREAMS))

    def update_active(self):
        return self.update_pending or self.env.update_busy

    def set_in_use(self, coef_set):
        return any(self.not_stopped(s) and self.cfg[s].coef_set == coef_set
                   for s in range(NUM_STREAMS))

    def set_armed(self, coef_set):
        return any(self.switch_armed[s] and self.pending[s].coef_set == coef_set
                   for s in range(NUM_STREAMS))

    def stream_load(self, stream):
        """Block rate a running stream counts with in the budget."""
        cfg = self.cfg[stream]
        if self.switch_armed[stream]:
            return largest_rate(cfg, self.pending[stream])
        return block_rate(cfg.rate, cfg.decim)

    def running_load(self, skip=None):
        return sum((self.stream_load(s) for s in range(NUM_STREAMS)
                    if s != skip and self.not_stopped(s)), Fraction(0))

    @staticmethod
    def phase_refusals(cfg, taps):
        """The phase must name a branch below M and leave room for the set's taps."""
        broken = []
        if 1 <= cfg.decim <= 8 and cfg.phase >= cfg.decim:
            broken.append("phase")
        if 1 <= taps <= TAPS_MAX and taps + cfg.phase > TAPS_MAX:
            broken.append("phase_taps")
        return broken

    def config_refusals(self, cfg, taps):
        """The configuration rules that an enable and an arm share."""
        broken = []
        ratio_ok = 1 <= cfg.interp <= 8 and 1 <= cfg.decim <= 8
        if not ratio_ok or gcd(cfg.interp, cfg.decim) != 1:
            broken.append("ratio")
        if cfg.rate not in CYCLES_PER_SAMPLE or cfg.packing not in (0, 1, 2):
            broken.append("codes")
        if not 1 <= taps <= TAPS_MAX:
            broken.append("taps")
        broken += self.phase_refusals(cfg, taps)
        if ratio_ok and cfg.rate in CYCLES_PER_SAMPLE:
            cps = CYCLES_PER_SAMPLE[cfg.rate]
            if cfg.interp > cfg.decim * cps:
                broken.append("output_rate")
            if self.period % (cps * cfg.decim) != 0:
                broken.append("period")
            if cfg.interp * (cfg.late_limit - LATE_MIN) < cfg.delay_drop * cfg.decim * cps:
                broken.append("drop_room")
        return broken

    def enable_refusals(self, stream):
        """Names of every enable rule that the stream breaks now."""
        cfg = self.cfg[stream]
        broken = []
        ratio_ok = 1 <= cfg.interp <= 8 and 1 <= cfg.decim <= 8
        if not ratio_ok or gcd(cfg.interp, cfg.decim) != 1:
            broken.append("ratio")
        if cfg.rate not in CYCLES_PER_SAMPLE or cfg.packing not in (0, 1, 2):
            broken.append("codes")
        if cfg.delay_drop > 63:
            broken.append("delay_drop")
        if not 1 <= self.taps[cfg.coef_set] <= TAPS_MAX:
            broken.append("taps")
        broken += self.phase_refusals(cfg, self.taps[cfg.coef_set])
        if ratio_ok and cfg.rate in CYCLES_PER_SAMPLE:
            cps = CYCLES_PER_SAMPLE[cfg.rate]
            if cfg.interp > cfg.decim * cps:
                broken.append("output_rate")
            load = Fraction(1, cps * cfg.decim) + self.running_load(skip=stream)
            if load > RATE_BUDGET:
                broken.append("block_rate")
            if self.period % (cps * cfg.decim) != 0:
                broken.append("period")
            if cfg.late_limit * cfg.interp < LATE_MIN * cfg.interp + cfg.delay_drop * cfg.decim * cps:
                broken.append("drop_room")
        if cfg.late_limit < LATE_MIN or cfg.early_limit <= cfg.late_limit:
            broken.append("limits")
        if cfg.timing_advance + D_ALIGN >= self.period:
            broken.append("advance")
        ahead = (cfg.arm_frame - self.env.frame_now) % 65536
        if not 2 <= ahead <= 32767:
            broken.append("arm_frame")
        if not self.stopped(stream):
            broken.append("not_stopped")
        if self.busy:
            broken.append("busy")
        return broken

    def arm_refusals(self, stream, frame):
        """Names of every arm check that a write of SWITCH with ARM set for frame breaks now."""
        cfg = self.cfg[stream]
        pending = self.pending[stream]
        env = self.env
        broken = []
        if not self.enable[stream]:
            broken.append("not_running")
        if self.switch_armed[stream]:
            broken.append("armed")
        view = StreamConfig(**{**cfg.__dict__, "rate": pending.rate, "interp": pending.interp,
                               "decim": pending.decim, "coef_set": pending.coef_set,
                               "phase": pending.phase})
        broken += self.config_refusals(view, self.taps[pending.coef_set])
        distance = frame_distance(frame, env.frame_now)
        if not 2 <= distance <= 32767:
            broken.append("distance")
        if not self.started[stream] and distance <= frame_distance(cfg.arm_frame, env.frame_now):
            broken.append("arm_frame")
        if self.elapsed() >= distance * env.epoch_period + cfg.timing_advance - cfg.early_limit:
            broken.append("window")
        if not ({"ratio", "codes"} & set(broken)) and self.enable[stream]:
            load = self.running_load(skip=stream) + largest_rate(cfg, pending)
            if load > RATE_BUDGET:
                broken.append("budget")
        return broken

    def elapsed(self):
        """Radio time since the latest epoch, on the 40-bit clock as a signed number."""
        return (self.env.time_now - self.env.epoch + TIME_HALF) % (2 * TIME_HALF) - TIME_HALF

    def window_time(self, stream, frame):
        """First radio time at which the window of sample 0 of frame has opened."""
        cfg = self.cfg[stream]
        distance = frame_distance(frame, self.env.frame_now)
        return (self.env.epoch + distance * self.env.epoch_period + cfg.timing_advance
                - cfg.early_limit)

    def frame_seen(self):
        """The packet side has seen FRAME_NOW, which starts the arm frame of an enabled stream."""
        for s in range(NUM_STREAMS):
            if self.enable[s] and self.cfg[s].arm_frame == self.env.frame_now:
                self.started[s] = True

    def stop(self, stream):
        """A stop starts: ENABLE clears and an armed switch is cancelled."""
        self.enable[stream] = False
        self.started[stream] = False
        if self.switch_armed[stream]:
            self.switch_armed[stream] = False
            self.switch_cancelled[stream] = True

    def switch_taken(self, stream):
        """The radio side reports the switch taken. Returns whether the registers take it."""
        if not self.switch_armed[stream]:
            return False
        cfg = self.cfg[stream]
        pending = self.pending[stream]
        cfg.rate, cfg.interp, cfg.decim = pending.rate, pending.interp, pending.decim
        cfg.coef_set, cfg.phase, cfg.gain = pending.coef_set, pending.phase, pending.gain
        self.switch_armed[stream] = False
        self.switch_done[stream] = True
        self.irq_status |= 1 << IRQ_SWITCH_DONE
        return True

    # Address map

    @staticmethod
    def decode(addr):
        if addr & 3:
            return None
        if addr <= REASSEMBLY_TIMEOUT:
            return ("global", addr)
        if 0x0100 <= addr < 0x0180:
            return ("eaxc", (addr - 0x0100) // 0x40, (addr & 0x3F) // 4)
        if 0x0200 <= addr < 0x0220:
            return ("taps", (addr - 0x0200) // 4)
        if 0x0400 <= addr < 0x0600 and (addr & 0x3F) <= SWITCH:
            return ("stream", (addr - 0x0400) // 0x40, addr & 0x3F)
        if 0x1000 <= addr < 0x1800 and (addr & 0xFF) // 4 < TAPS_MAX:
            return ("coef", (addr - 0x1000) // 0x100, (addr & 0xFF) // 4)
        if 0x2000 <= addr < 0x2800 and (addr & 0xFF) < 8 * STREAM_COUNTERS:
            return ("scount", (addr - 0x2000) // 0x100, (addr & 0xFF) // 8, (addr >> 2) & 1)
        if 0x2800 <= addr < 0x2880 and (addr & 0x3F) < 8 * PORT_COUNTERS:
            return ("pcount", (addr - 0x2800) // 0x40, (addr & 0x3F) // 8, (addr >> 2) & 1)
        if CORRECTED <= addr < CORRECTED + 8 * GLOBAL_COUNTERS:
            return ("gcount", 0, (addr & 0xF) // 8, (addr >> 2) & 1)
        return None

    # Accesses

    def write(self, addr, data, strb=0xF):
        """Apply a write. Returns (error, effects) with effects a set of pulses."""
        where = self.decode(addr)
        if where is None or strb != 0xF:
            return True, set()
        kind = where[0]
        effects = set()
        if kind == "global":
            reg = where[1]
            if reg == FRAME_PERIOD:
                value = data & 0xFFFFFF
                if self.any_not_stopped() or self.update_active() or value < PERIOD_MIN:
                    return True, effects
                self.period = value
                self.update_pending = True
                effects.add("period")
            elif reg == FRAME_LOAD:
                if (self.any_not_stopped() or self.update_active() or self.busy
                        or self.env.radio_in_reset):
                    return True, effects
                self.frame_load = data & 0xFFFF
                self.update_pending = True
                effects.add("load")
            elif reg == HIGH_WATER:
                effects.add("high_water")
            elif reg == IRQ_STATUS:
                self.irq_status &= ~data & IRQ_MASK
            elif reg == IRQ_ENABLE:
                self.irq_enable = data & IRQ_MASK
            elif reg == ECC_LOG:
                if data & LOG_VALID:
                    self.log = 0
            elif reg == ECC_INJECT:
                if self.inject_refused(data):
                    return True, effects
                self.inject_write(data)
            elif reg == ECC_STATUS:
                self.ecc_status &= ~data & (STATUS_INJECTED | STATUS_MISSED)
            elif reg == REASSEMBLY:
                if self.any_not_stopped():
                    return True, effects
                self.reassembly = data & 1
            elif reg == REASSEMBLY_TIMEOUT:
                if data & 0xFFFFFF < TIMEOUT_MIN:
                    return True, effects
                self.timeout = data & 0xFFFFFF
            else:
                return True, effects
        elif kind == "eaxc":
            _, port, entry = where
            self.eaxc[port][entry] = data & 0x8007FFFF
        elif kind == "taps":
            if self.set_in_use(where[1]) or self.set_armed(where[1]):
                return True, effects
            self.taps[where[1]] = data & 0x3F
        elif kind == "coef":
            _, coef_set, tap = where
            if self.set_in_use(coef_set) or self.set_armed(coef_set):
                return True, effects
            self.coef[coef_set][tap] = data & 0x3FFFF
        elif kind == "stream":
            _, stream, offset = where
            cfg = self.cfg[stream]
            if offset == ENABLE:
                if data & 1:
                    if self.enable_refusals(stream):
                        return True, effects
                    self.enable[stream] = True
                    self.started[stream] = False
                else:
                    self.stop(stream)
            elif offset == SSTATUS:
                if data & 2:
                    self.align_error[stream] = False
                if data & 4:
                    self.arm_missed[stream] = False
                if data & STATUS_SWITCH_DONE:
                    self.switch_done[stream] = False
                if data & STATUS_SWITCH_CANCELLED:
                    self.switch_cancelled[stream] = False
            elif offset in (PENDING_CFG, PENDING_GAIN):
                if self.switch_armed[stream]:
                    return True, effects
                if offset == PENDING_CFG:
                    self.pending[stream].set_word(data)
                else:
                    self.pending[stream].gain = data & 0x3FFFF
            elif offset == SWITCH:
                if not data & SWITCH_ARM or self.arm_refusals(stream, data & 0xFFFF):
                    return True, effects
                self.switch_armed[stream] = True
                self.switch_frame[stream] = data & 0xFFFF
                effects.add("armed")
            else:
                if not self.stopped(stream):
                    return True, effects
                if offset == CFG:
                    cfg.set_cfg_word(data)
                elif offset == EARLY_LIMIT:
                    cfg.early_limit = data & 0xFFFFFF
                elif offset == LATE_LIMIT:
                    cfg.late_limit = data & 0xFFFFFF
                elif offset == TIMING_ADVANCE:
                    cfg.timing_advance = data & 0xFFFFFF
                elif offset == ARM_FRAME:
                    cfg.arm_frame = data & 0xFFFF
                elif offset == GAIN:
                    cfg.gain = data & 0x3FFFF
        else:
            return True, effects
        return False, effects

    def counter_value(self, where):
        kind, group, index, _ = where
        if kind == "scount":
            return self.stream_count[group][index]
        if kind == "gcount":
            return self.global_count[index]
        return self.port_count[group][index]

    def read(self, addr):
        """Returns (error, value). Counter words follow the latch rule."""
        where = self.decode(addr)
        if where is None:
            return True, 0
        kind = where[0]
        if kind == "global":
            word = self.global_word(where[1])
            if where[1] == TOD_SEC_LO:
                self.tod_high = self.env.tod_sec >> 32
                self.tod_nsec = self.env.tod_nsec
            if where[1] == TOD_SEC_HI and self.tod_high is not None:
                word = self.tod_high
            if where[1] == TOD_NSEC and self.tod_high is not None:
                word = self.tod_nsec
            return False, word
        if kind == "eaxc":
            return False, self.eaxc[where[1]][where[2]]
        if kind == "taps":
            return False, self.taps[where[1]]
        if kind == "coef":
            return False, self.coef[where[1]][where[2]]
        if kind == "stream":
            return False, self.stream_word(where[1], where[2])
        value = self.counter_value(where)
        tag = addr & ~7
        if where[3] == 0:
            self.latch = (tag, value >> 32)
            return False, value & 0xFFFFFFFF
        if self.latch is not None and self.latch[0] == tag:
            return False, self.latch[1]
        return False, value >> 32

    def global_word(self, reg):
        env = self.env
        words = {
            ID: BLOCK_ID,
            FRAME_PERIOD: self.period,
            FRAME_LOAD: self.frame_load,
            FRAME_NOW: env.frame_now,
            TOD_SEC_LO: env.tod_sec & 0xFFFFFFFF,
            TOD_SEC_HI: env.tod_sec >> 32,
            TOD_NSEC: env.tod_nsec,
            STATUS: int(self.busy) | int(self.update_active()) << 1,
            FREE_CELLS: env.free_cells,
            HIGH_WATER: env.high_water,
            IRQ_STATUS: self.irq_status,
            IRQ_ENABLE: self.irq_enable,
            STREAM_STOPPED: sum(int(self.stopped(s)) << s for s in range(NUM_STREAMS)),
            ECC_LOG: self.log,
            ECC_INJECT: self.inject,
            ECC_STATUS: self.ecc_status,
            REASSEMBLY: self.reassembly,
            REASSEMBLY_TIMEOUT: self.timeout,
        }
        return words[reg]

    def stream_word(self, stream, offset):
        cfg = self.cfg[stream]
        pending = self.pending[stream]
        words = {
            CFG: cfg.cfg_word(),
            EARLY_LIMIT: cfg.early_limit,
            LATE_LIMIT: cfg.late_limit,
            TIMING_ADVANCE: cfg.timing_advance,
            ARM_FRAME: cfg.arm_frame,
            GAIN: cfg.gain,
            ENABLE: int(self.enable[stream]),
            SSTATUS: (int(self.stopped(stream)) | int(self.align_error[stream]) << 1
                      | int(self.arm_missed[stream]) << 2
                      | STATUS_SWITCH_DONE * self.switch_done[stream]
                      | STATUS_SWITCH_CANCELLED * self.switch_cancelled[stream]),
            PENDING_CFG: pending.word(),
            PENDING_GAIN: pending.gain,
            SWITCH: self.switch_frame[stream] | SWITCH_ARM * self.switch_armed[stream],
        }
        return words[offset]

    # Events

    def irq_line(self):
        return bool(self.irq_status & self.irq_enable)

    def radio_reset(self):
        self.irq_status |= 1 << IRQ_RADIO_RESET
        for s in range(NUM_STREAMS):
            self.stop(s)
        self.busy = True

    def settle(self):
        """Conditions that end by themselves once the datapath is quiet."""
        if self.busy and not self.any_not_stopped() and not self.env.radio_in_reset:
            self.busy = False
        if not self.env.update_busy:
            self.update_pending = False

    def radio_event(self, stream, arm_missed=False, align_error=False, saturated=False,
                    last_guard=False):
        if arm_missed:
            self.arm_missed[stream] = True
            self.stop(stream)
            self.irq_status |= 1 << IRQ_ARM_MISSED
        if align_error:
            self.align_error[stream] = True
            self.irq_status |= 1 << IRQ_ALIGN_ERROR
            self.count(stream, COUNT_ALIGN_ERROR)
        if saturated:
            self.irq_status |= 1 << IRQ_SATURATION
            self.count(stream, COUNT_SATURATED)
        if last_guard:
            self.irq_status |= 1 << IRQ_LAST_GUARD
            self.count(stream, COUNT_LAST_GUARD)

    def count(self, stream, counter, amount=1):
        self.stream_count[stream][counter] = (self.stream_count[stream][counter] + amount) & COUNTER_MASK

    def reasm_event(self, stream, kind):
        self.count(stream, REASM_COUNTER[kind])
        if kind == REASM_ENTRY_DROP:
            self.irq_status |= 1 << IRQ_REASSEMBLY_DROP

    def outcome(self, port, code):
        self.port_count[port][code] = (self.port_count[port][code] + 1) & COUNTER_MASK
        if code == OUTCOME_NO_CELL:
            self.irq_status |= 1 << IRQ_NO_CELL

    # Payload protection

    def armed(self):
        return bool(self.inject & INJECT_ARM)

    def inject_refused(self, data, armed_at_setup=None):
        """Refusal of an ECC_INJECT write, ARM taken from the setup cycle."""
        if not data & INJECT_ARM:
            return False
        armed = self.armed() if armed_at_setup is None else armed_at_setup
        bit_a, bit_b = data & 0xFF, (data >> 8) & 0xFF
        double, cell = (data >> 16) & 1, (data >> 19) & 0x1F
        return (armed or bit_a >= CODE_BITS or cell >= MAX_FRAME_CELLS
                or (double and (bit_b >= CODE_BITS or bit_b == bit_a)))

    def inject_write(self, data):
        if data & INJECT_ARM:
            self.inject = data & (INJECT_FIELDS | INJECT_ARM)
            self.taken = False
        elif self.taken:
            self.inject = (data & INJECT_FIELDS) | INJECT_ARM
        else:
            self.inject = data & INJECT_FIELDS

    def offered(self):
        """The injection as the parsers see it, (arm, port, fields)."""
        return self.armed() and not self.taken, (self.inject >> 24) & 1, self.inject & INJECT_FIELDS

    def inject_taken(self):
        assert self.armed() and not self.taken
        self.taken = True

    def inject_finished(self, done):
        self.inject &= ~INJECT_ARM
        self.taken = False
        self.ecc_status |= STATUS_INJECTED if done else STATUS_MISSED

    def word_counts(self, corrected, uncorrectable):
        self.global_count[0] = (self.global_count[0] + corrected) & COUNTER_MASK
        self.global_count[1] = (self.global_count[1] + uncorrectable) & COUNTER_MASK
        if corrected:
            self.irq_status |= 1 << IRQ_CORRECTED
        if uncorrectable:
            self.irq_status |= 1 << IRQ_UNCORRECTABLE

    def log_error(self, entry):
        if not self.log & LOG_VALID:
            self.log = LOG_VALID | entry
