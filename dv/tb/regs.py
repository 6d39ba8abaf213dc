# Register map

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
CORRECTED = 0x2900
UNCORRECTABLE = 0x2908

ID_VALUE = 0x42424A14
RESET_PERIOD = 4_915_200
NUM_CELLS = 8192
REASSEMBLY_TIMEOUT_RESET = 49_152
REASSEMBLY_TIMEOUT_MIN = 1024

IRQ_RADIO_RESET = 1 << 0
IRQ_ALIGN_ERROR = 1 << 1
IRQ_ARM_MISSED = 1 << 2
IRQ_NO_CELL = 1 << 3
IRQ_SATURATION = 1 << 4
IRQ_LAST_GUARD = 1 << 5
IRQ_UNCORRECTABLE = 1 << 6
IRQ_CORRECTED = 1 << 7
IRQ_SWITCH_DONE = 1 << 8
IRQ_REASSEMBLY_DROP = 1 << 9

ECC_LOG_VALID = 1 << 31
# bank group and row of the logged cell
ECC_LOG_CELL = 0x1FFF << 11
ECC_INJECT_ARM = 1 << 31
ECC_INJECTED = 1 << 0
ECC_MISSED = 1 << 1

# Stream counters after the arrival classes
ECC_ZEROED = 12
REASSEMBLED = 13
FRAGMENTS_DROPPED = 14
ENTRIES_DROPPED = 15

# Stream register offsets
CFG = 0x00
EARLY_LIMIT = 0x04
LATE_LIMIT = 0x08
TIMING_ADVANCE = 0x0C
ARM_FRAME = 0x10
GAIN = 0x14
ENABLE = 0x18
STREAM_STATUS = 0x1C
PENDING_CFG = 0x20
PENDING_GAIN = 0x24
SWITCH = 0x28

SWITCH_ARM = 1 << 31
STATUS_SWITCH_DONE = 1 << 3
STATUS_SWITCH_CANCELLED = 1 << 4

# Phase field of CFG and PENDING_CFG, bits 26:24
PHASE_SHIFT = 24
PHASE_MASK = 0x7 << PHASE_SHIFT


def pending_word(pending):
    return (pending.rate | pending.L << 4 | pending.M << 8 | pending.coef_set << 12
            | pending.phase << PHASE_SHIFT)


def eaxc_entry(port, entry):
    return 0x0100 + 0x40 * port + 4 * entry


def eaxc_word(eaxc_id, stream, valid=True):
    return (int(valid) << 31) | (stream << 16) | eaxc_id


def tap_count(coef_set):
    return 0x0200 + 4 * coef_set


def tap(coef_set, index):
    return 0x1000 + 0x100 * coef_set + 4 * index


def stream_reg(stream, offset):
    return 0x0400 + 0x40 * stream + offset


def stream_counter(stream, counter):
    return 0x2000 + 0x100 * stream + 8 * counter


def port_counter(port, outcome):
    return 0x2800 + 0x40 * port + 8 * outcome
