# Tests of the capture handshake model

import capture

WINDOW = 24
SHIFT = 152


def run(mode, delay, timeout, windows=3, phase=0):
    return capture.run_windows(capture.ClockController(mode, delay), windows, WINDOW, SHIFT,
                               timeout, phase)


def test_acknowledge_in_window():
    for phase in (0, 1):
        result = run(capture.NORMAL, 4, 100, phase=phase)
        assert (result.errors, result.requests, result.acknowledged) == (0, 3, 3)


def test_request_to_synchronized_acknowledge():
    # The request falls in the cycle after the acknowledge is seen, delay + 5 cycles after it rose
    result = run(capture.NORMAL, 4, 100, windows=1)
    assert result.last_fall == SHIFT + 4 + 6


def test_late_acknowledge_counts_the_window():
    result = run(capture.NORMAL, 50, 100)
    assert (result.errors, result.requests, result.acknowledged) == (3, 3, 0)
    assert result.closed > result.last_fall


def test_missing_acknowledge_is_released():
    result = run(capture.NEVER, 4, 100)
    assert (result.errors, result.requests) == (6, 3)
    assert result.closed == result.last_fall + 100 - 1


def test_timeout_inside_the_window():
    result = run(capture.NEVER, 4, 10)
    assert (result.errors, result.requests) == (6, 3)
    assert result.last_fall == 2 * (SHIFT + WINDOW) + SHIFT + 10


def test_no_timeout_waits_for_the_answer():
    result = run(capture.NORMAL, 50, 0)
    assert (result.errors, result.requests) == (3, 3)


def test_no_timeout_and_no_answer_gives_one_request():
    result = run(capture.NEVER, 4, 0)
    assert (result.errors, result.requests) == (3, 1)


def test_release_before_the_next_window():
    # Released after the next window: that window has no request and counts its own error
    result = capture.run_windows(capture.ClockController(capture.NEVER, 4), 2, WINDOW, 40, 100, 0)
    assert result.requests == 1
    assert result.errors == 3
