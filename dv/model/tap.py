# TAP reference model

IR_WIDTH = 4
IR_CAPTURE = 0b0001

IDCODE = 0x1
REG_ACCESS = 0x8
INJECT = 0x9
BYPASS = 0xF

IDCODE_VALUE = (0x1 << 28) | (0x465A << 12) | (0x000 << 1) | 1
IDCODE_WIDTH = 32
ACCESS_WIDTH = 51
INJECT_WIDTH = 34

FIFO_WORDS = 16
DROP_LIMIT = 0xFFFF

# Controller states in the standard's order
(RESET, IDLE, SELECT_DR, CAPTURE_DR, SHIFT_DR, EXIT1_DR, PAUSE_DR, EXIT2_DR, UPDATE_DR,
 SELECT_IR, CAPTURE_IR, SHIFT_IR, EXIT1_IR, PAUSE_IR, EXIT2_IR, UPDATE_IR) = range(16)

NEXT_STATE = {
    RESET: (IDLE, RESET),
    IDLE: (IDLE, SELECT_DR),
    SELECT_DR: (CAPTURE_DR, SELECT_IR),
    CAPTURE_DR: (SHIFT_DR, EXIT1_DR),
    SHIFT_DR: (SHIFT_DR, EXIT1_DR),
    EXIT1_DR: (PAUSE_DR, UPDATE_DR),
    PAUSE_DR: (PAUSE_DR, EXIT2_DR),
    EXIT2_DR: (SHIFT_DR, UPDATE_DR),
    UPDATE_DR: (IDLE, SELECT_DR),
    SELECT_IR: (CAPTURE_IR, RESET),
    CAPTURE_IR: (SHIFT_IR, EXIT1_IR),
    SHIFT_IR: (SHIFT_IR, EXIT1_IR),
    EXIT1_IR: (PAUSE_IR, UPDATE_IR),
    PAUSE_IR: (PAUSE_IR, EXIT2_IR),
    EXIT2_IR: (SHIFT_IR, UPDATE_IR),
    UPDATE_IR: (IDLE, SELECT_DR),
}


def next_state(state, tms):
    return NEXT_STATE[state][int(bool(tms))]


def data_register(instruction):
    """Length of the data register an instruction selects."""
    return {IDCODE: IDCODE_WIDTH, REG_ACCESS: ACCESS_WIDTH, INJECT: INJECT_WIDTH}.get(instruction, 1)


def scan_out(captured, length, shifted_in, scan_length):
    """Bits seen on tdo when a register of length bits holding captured is shifted
    scan_length times: the captured bits, then the bits shifted in."""
    mask = (1 << scan_length) - 1
    return (captured | (shifted_in << length)) & mask


def access_request(write, addr, data, start=True):
    return (int(start) << 49) | (int(write) << 48) | ((addr & 0xFFFF) << 32) | (data & 0xFFFFFFFF)


def access_capture(error, busy, write, addr, data):
    return (int(error) << 50) | (int(busy) << 49) | (int(write) << 48) | ((addr & 0xFFFF) << 32) \
        | (data & 0xFFFFFFFF)


def inject_request(word, last, push=True):
    return (int(push) << 33) | (int(last) << 32) | (word & 0xFFFFFFFF)


def inject_capture(discarding, open_bit, dropped, free):
    return (int(discarding) << 33) | (int(open_bit) << 32) | ((min(dropped, DROP_LIMIT)) << 16) \
        | (free & 0xFF)

