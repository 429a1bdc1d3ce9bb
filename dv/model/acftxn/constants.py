"""Field codes, register addresses and reset values of the block's interface."""

# Completion status
OK = 0
UNCORRECTABLE = 1
PROFILE_ERROR = 2
FRAMING_ERROR = 3
INVALID = 4
ABORTED = 5
STATE_ERROR = 6
STATUS_NAMES = {
    OK: "OK",
    UNCORRECTABLE: "UNCORRECTABLE",
    PROFILE_ERROR: "PROFILE_ERROR",
    FRAMING_ERROR: "FRAMING_ERROR",
    INVALID: "INVALID",
    ABORTED: "ABORTED",
    STATE_ERROR: "STATE_ERROR",
}
DATA_STATUSES = (OK, UNCORRECTABLE)

# cpl_stage values; the interface names the stages but gives no codes, so these are our reading
STAGE_NONE = 0
STAGE_HARD = 1
STAGE_SOFT1 = 2
STAGE_SOFT3 = 3

# Command fields
OP_DECODE = 0
OP_ENCODE = 1

# Completion path of a result; a job whose path depends on timing the model cannot see may
# take either the hard path or the soft path after a failed HARD stage
PATH_HARD = 0
PATH_SOFT_AFTER_HARD = 1
PATH_SOFT = 2
PATH_EITHER = 3

POLICY_HARD = 1
POLICY_SOFT1 = 2
POLICY_SOFT3 = 4

# ALGORITHM, bit 31 of the CFG word
ALGORITHM_MINSUM = 0
ALGORITHM_TABLE = 1
ALGORITHM_BIT = 31
ALGORITHM_NAMES = {ALGORITHM_MINSUM: "min-sum", ALGORITHM_TABLE: "table"}

NUM_SLOTS = 8
WORDS_PER_PROFILE = 4
TAG_COUNT = 256
PENDING_DEPTH = 16
IN_FLIGHT = 4
DROP_COUNT_MAX = 0xFFFF
STATUS_FIELDS = 0x0000_071F
COUNTER_MAX = 0xFFFF_FFFF

# Registers
REG_ID = 0x000
REG_STATUS = 0x004
REG_ABORT = 0x008
REG_COMMIT = 0x00C
REG_COMMIT_STATUS = 0x010
REG_PARITY_INJECT = 0x014
REG_DROP_COUNT = 0x018
REG_RESTART_LIMIT = 0x01C
REG_STATE_INJECT = 0x020
REG_CONTEXTS = 0x024
REG_TRACK_BOUND = 0x028
REG_LIVE = 0x040
REG_STAGING = 0x100
REG_BANK0 = 0x110
REG_BANK1 = 0x120
REG_IRQ_STATUS = 0x400
REG_IRQ_ENABLE = 0x404
REG_STATE_ERROR_LAST = 0x408
REG_TRACK_OFFSET = 0x440
REG_TRACK_ACCUMULATOR = 0x460
REG_CORRECTED = 0x500
REG_UNCORRECTABLE = 0x504
REG_HISTOGRAM = 0x508
REG_STATE_ERRORS = 0x52C
REG_UP = 0x530
HISTOGRAM_BINS = 9
SLOT_STRIDE = 0x40
ID_VALUE = 0x4143_4631

IRQ_DONE = 1 << 0
IRQ_UNCORRECTABLE = 1 << 1
IRQ_ERROR = 1 << 2
IRQ_DROP = 1 << 3
IRQ_COMMIT = 1 << 4
IRQ_STATE = 1 << 5
IRQ_TRACK = 1 << 6
IRQ_MASK = 0x7F

STORE_BANK0 = 0
STORE_BANK1 = 1
STORE_STAGING = 2

RESET_PROFILE = (0x7445_0002, 0x0000_1A06, 0x1C04_040C, 0x141C_1C04)
RESTART_LIMIT_RESET = 1
RESTART_LIMIT_MAX = 3

# Codeword contexts of the iterative decoder, and how many CONTEXTS lets bind at once
CONTEXT_COUNT = 3
CONTEXTS_MIN = 2
CONTEXTS_RESET = 3

# Read-threshold tracking
OFFSET_BITS = 8
BOUND_RESET = 127
BOUND_FIELDS = 0x7F
LIMIT_MAX = 1023
LIMIT_LSB = 16
OFFSET_CODE_BITS = 12


def staging_addr(slot, word):
    return REG_STAGING + SLOT_STRIDE * slot + 4 * word


def bank_addr(slot, bank, word):
    return (REG_BANK0 if bank == 0 else REG_BANK1) + SLOT_STRIDE * slot + 4 * word


def corrected_addr(slot):
    return REG_CORRECTED + SLOT_STRIDE * slot


def uncorrectable_addr(slot):
    return REG_UNCORRECTABLE + SLOT_STRIDE * slot


def histogram_addr(slot, index):
    return REG_HISTOGRAM + SLOT_STRIDE * slot + 4 * index


def live_addr(slot):
    return REG_LIVE + 4 * slot


def inject_value(slot, store, word):
    return (slot & 7) | ((store & 3) << 4) | ((word & 3) << 8)


def state_errors_addr(slot):
    return REG_STATE_ERRORS + SLOT_STRIDE * slot


def up_addr(slot):
    return REG_UP + SLOT_STRIDE * slot


def track_offset_addr(slot):
    return REG_TRACK_OFFSET + 4 * slot


def track_accumulator_addr(slot):
    return REG_TRACK_ACCUMULATOR + 4 * slot
