# Register reset values at the top level

import casefile as cf
import registers as rg
from scenario import Scenario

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
    corners, the centre and the last tile of each hub of the large one."""
    if build.name == "small":
        return list(range(build.tiles))
    grid = build.grid
    last = build.tiles - 1
    corners = [0, grid - 1, last - (grid - 1), last]
    return sorted(set(corners + [build.tiles // 2 + grid // 2, 3, 7, last - 4]))


def reset_values_case(build):
    case = Scenario(f"reset_values_{build.name}", build,
                    [(index * 5 + 3) % 15 for index in range(build.tiles)],
                    "tile table words read in the first cycle after reset, then the "
                    "controller registers after the repair boot", 808, 2000000)
    tiles = first_read_tiles(build)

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
