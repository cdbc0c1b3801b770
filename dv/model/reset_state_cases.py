# Stream window after a core reset

import casefile as cf
import packets as pk
import registers as rg
from scenario import Scenario

# State word of a stream never opened since the last core reset: state FREE (0), and
# no closed, end marker, buffered packet, held, flagged or done-left bit
FREE_STATE_WORD = 0
FREE_STATE_MASK = 0x01FF03FF

# Words that read 0 for a stream never opened, and words that always read 0
UNOPENED_ZERO_WORDS = [rg.STREAM_SHIFT_SLOTS, rg.STREAM_LOST, rg.STREAM_FAILS,
                       rg.STREAM_OVERFLOWS, rg.STREAM_EGRESS_DROPS, rg.STREAM_CAPTURE_ERRORS]
RESERVED_WORDS = [12, 13, 14, 15]


def check_unopened(case, streams):
    for stream in streams:
        case.out.apb_read(rg.stream_word(stream, rg.STREAM_STATE), FREE_STATE_WORD,
                          FREE_STATE_MASK)
        for word in UNOPENED_ZERO_WORDS + RESERVED_WORDS:
            case.out.apb_read(rg.stream_word(stream, word), 0)


def stream_reset_state_case(build):
    case = Scenario(f"stream_reset_state_{build.name}", build,
                    [index % 4 for index in range(build.tiles)],
                    "stream window of unopened streams after reset, read first in the "
                    "first cycle after reset", 707, 400000)
    streams = range(build.streams)

    # Read the state word in the first cycle after reset, then every stream
    case.boot(reset_flags=cf.RESET_APB_FIRST, apb_addr=rg.stream_word(0, rg.STREAM_STATE),
              apb_expected=FREE_STATE_WORD)
    case.finish_boot(check_table=False)
    check_unopened(case, streams)

    # Run one stream to its end marker, so its flags are set before the next reset
    rect = pk.Rect(0, 0, build.grid - 1, 0, pk.TYPE_ANY)
    spec = case.make_stream(3, rect, patterns=1, divisor=4, window=96, fails=0)
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    case.send_stream(spec)
    case.out.wait_drain(case.stream_cycles(spec))
    case.check_stream_stats(spec, results)

    # After another core reset every stream is unopened again
    case.boot(reset_flags=cf.RESET_APB_FIRST, apb_addr=rg.stream_word(3, rg.STREAM_STATE),
              apb_expected=FREE_STATE_WORD)
    case.finish_boot(check_table=False)
    check_unopened(case, streams)
    return case


CASES = {
    "stream_reset_state": stream_reset_state_case,
}

BUILD_LIST = {
    "stream_reset_state": ["small"],
}
