# Diagnosis streams for the top-level testbench

import sys
import pathlib

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

import network as nw  # noqa: E402
import packets as pk  # noqa: E402
import registers as rg  # noqa: E402
from scenario import Scenario  # noqa: E402
from tile import CHAIN_LENGTH, SCAN_CELLS, TileScan, load_slots  # noqa: E402

GENERATOR = "dv/diag/run_diag.py"

# Stream to the netlist tile
TILE_X = 2
TILE_Y = 1
PATTERNS = 16
DIVISOR = 4
WINDOW = 96
CAPTURE_OFFSET = 4
CAPTURE_TIMEOUT = 48
PATTERN_SEED = 1709

# Every slot of the stream may fail, so the log limit covers all of them, and egress is
# always ready, so no fail entry is dropped there.
FAIL_LIMIT = PATTERNS * CHAIN_LENGTH
SECTION_CYCLES = 80000


def tile_index():
    return nw.SMALL.index(TILE_X, TILE_Y)


def pattern_loads(seed=PATTERN_SEED):
    """Random scan-in bytes of every pattern, drawn as the reference model draws them."""
    rng = nw.make_rng(seed)
    loads = []
    for _ in range(PATTERNS):
        vector = 0
        for _ in range(SCAN_CELLS // 62 + 1):
            vector = (vector << 62) | int(rng.integers(0, 1 << 62))
        loads.append(load_slots(vector & ((1 << SCAN_CELLS) - 1)))
    return loads


def reference_samples(loads):
    """scan_out bytes of the reference model's tile for the same loads."""
    tile = TileScan()
    samples = []
    for load in loads:
        samples.append([tile.shift(value)[1] for value in load])
        tile.capture()
    return samples


class ReplayTile:
    """A tile whose scan_out bytes are the fault simulator's, in shift order."""

    def __init__(self, samples):
        self.samples = [int(value) for pattern in samples for value in pattern]
        self.position = 0

    def reset(self):
        self.position = 0

    def key(self):
        return ("replay", id(self))

    def copy(self):
        return self

    def shift(self, scan_in):
        value = self.samples[self.position]
        self.position += 1
        return 0xFF, value

    def capture(self):
        pass


def records(loads, good):
    return [pk.compare_record(value, int(good[pattern][slot]), 0xFF)
            for pattern, load in enumerate(loads) for slot, value in enumerate(load)]


def diagnosis_case(name, description, loads, good, faulty_list):
    """One boot and one stream per faulty core; stream k + 1 runs with fault k forced."""
    if len(faulty_list) > 63:
        raise ValueError("at most 63 streams in one case")
    case = Scenario(name, nw.SMALL, [0] * nw.SMALL.tiles, description, PATTERN_SEED,
                    SECTION_CYCLES * len(faulty_list))
    index = tile_index()
    rect = pk.Rect(TILE_X, TILE_Y, TILE_X, TILE_Y, pk.TYPE_ANY)
    stream_records = records(loads, good)
    expected = []
    for section, faulty in enumerate(faulty_list):
        case.chip.tiles[index] = ReplayTile(faulty)
        case.boot()
        case.finish_boot(check_table=False)
        case.budget(0xFFFF)
        case.out.egress_ready(1, 0)
        case.write_node(index, nw.NODE_CAPTURE_OFFSET, [CAPTURE_OFFSET, CAPTURE_TIMEOUT, FAIL_LIMIT])
        case.out.wait_drain(4000)
        spec = nw.StreamSpec(section + 1, rect, stream_records, CHAIN_LENGTH, DIVISOR, 1, WINDOW)
        _, results = case.expect_stream(spec)
        case.expect_fails(spec, results)
        case.send_stream(spec)
        case.out.wait_drain(case.stream_cycles(spec))
        case.check_stream_stats(spec, results)
        case.out.apb_read(rg.ERR_EGRESS_DROP, 0)
        result = results[index]
        if result.overflows:
            raise ValueError("the fail log limit is below the failing slots")
        expected.append(result.fails)
    return case, expected
