# Register reset values at the top level

import casefile as cf
import registers as rg
from scenario import Scenario

# STATUS after a core reset: admission held until repair-done, nothing else set
STATUS_RESET_WORD = 0x4
LIVE_BUDGET_RESET = 0xFFFF

# Stream window words that the stream reset state case leaves out
STREAM_COUNT_WORDS = [1, 2, 3, 4, 11]

# Tile table word before the tile's repair-loaded response: type 0, not harvested,
# type not valid, reserved bits 0
TILE_RESET_WORD = 0

# Controller and programmer registers that hold their reset value through a repair
# boot without traffic
BOOT_STABLE_RESETS = [
    (rg.CONTROL, 0x0),
    (rg.BUDGET, 0xFFFF),
    (rg.ADMITTED_WEIGHT, 0x0),
    (rg.PAUSING_WEIGHT, 0x0),
    (rg.AGE_LIMIT, 0x10),
    (rg.STREAM_TIMEOUT, 0x00100000),
    (rg.FUSE_READ_LATENCY, 0x2),
    (rg.FUSE_PULSE_WIDTH, 0x42A),
    (rg.FUSE_RETRY_LIMIT, 0x3),
    (rg.PROG_CONTROL, 0x0),
    (rg.PROG_STATUS, 0x0),
    (rg.PROG_SESSION_WORDS, 0x0),
    (rg.PROG_TOKEN_BITS, 0x0),
    (rg.PROG_RETRIES, 0x0),
    (rg.PROG_NEXT_FREE, 0x0),
    (rg.PROG_ENCODE_BYTES, 0x0),
    (rg.PROG_ENCODE_CYCLES, 0x0),
    (rg.PROG_SESSION_TILES, 0x0),
] + [(counter, 0x0) for counter in rg.ERROR_COUNTERS]


def first_read_tiles(build):
    """Tiles read in the first cycle after a reset: every tile of the small build, the
    first and last tile of the large one, whose repair boot takes far longer."""
    if build.name == "small":
        return list(range(build.tiles))
    return [0, build.tiles - 1]


def reset_values_case(build):
    case = Scenario(f"reset_values_{build.name}", build,
                    [(index * 5 + 3) % 15 for index in range(build.tiles)],
                    "tile table words read in the first cycle after reset, then the "
                    "controller registers after the repair boot", 808, 2000000)
    tiles = first_read_tiles(build)

    # Read STATUS in the first cycle after reset, then the live budget
    case.boot(reset_flags=cf.RESET_APB_FIRST, apb_addr=rg.STATUS,
              apb_expected=STATUS_RESET_WORD)
    case.out.apb_read(rg.LIVE_BUDGET, LIVE_BUDGET_RESET)
    case.finish_boot(check_table=False)

    # Check the counts of every stream that has not been opened
    for stream in range(build.streams):
        for word in STREAM_COUNT_WORDS:
            case.out.apb_read(rg.stream_word(stream, word), 0)

    # Read one tile word in the first cycle after each reset, before any tile has answered
    for tile in tiles:
        case.boot(reset_flags=cf.RESET_APB_FIRST, apb_addr=rg.TILE_WINDOW + 4 * tile,
                  apb_expected=TILE_RESET_WORD)
        case.finish_boot(check_table=False)

    # Check the registers that the repair boot leaves alone, then the loaded table
    for address, value in BOOT_STABLE_RESETS:
        case.out.apb_read(address, value)
    case.finish_boot(check_table=True)
    return case


CASES = {
    "reset_values": reset_values_case,
}

BUILD_LIST = {
    "reset_values": ["small", "large"],
}
