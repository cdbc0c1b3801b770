# Capture handshake model of one node and its tile clock controller

from dataclasses import dataclass

# Cycles from a request seen by the tile clock controller to its pulse and acknowledge
SYNC_STAGES = 2

NORMAL = 0
NEVER = 1


@dataclass
class ClockController:
    """The tile model's clock controller: acknowledge `delay` cycles after it sees a request."""
    mode: int = NORMAL
    delay: int = 4

    def __post_init__(self):
        self.state = "idle"
        self.count = 0

    def step(self, request):
        """Advance one edge; returns the acknowledge at the port in the cycle after it."""
        if self.state == "idle":
            if request:
                self.state = "wait" if self.mode == NORMAL else "ignore"
                self.count = self.delay
        elif self.state == "ignore":
            if not request:
                self.state = "idle"
        elif self.state == "wait":
            if self.count == 0:
                self.state = "pulse"
            else:
                self.count -= 1
        elif self.state == "pulse":
            self.state = "ack"
        elif self.state == "ack":
            if not request:
                self.state = "idle"
        return self.state == "ack"


@dataclass
class StreamCapture:
    errors: int
    requests: int
    acknowledged: int
    last_fall: int
    closed: int


def run_windows(clock, windows, window, shift_cycles, timeout, first_phase):
    """Run the node's capture rules over the windows of one stream, cycle by cycle.

    Window k starts at k * (shift_cycles + window) + shift_cycles. The stagger period is 2
    and the offset 0, so a request may rise only in window cycles whose parity makes the
    global count even, which first_phase gives for window cycle 0. Returns the capture
    errors, the requests, the windows acknowledged in time, the cycle of the last request
    fall and the cycle in which the last handshake closed.
    """
    period = shift_cycles + window
    starts = [k * period + shift_cycles for k in range(windows)]
    window_of = {}
    for index, first in enumerate(starts):
        for cycle in range(first, first + window):
            window_of[cycle] = index
    end = starts[-1] + window + 2 * timeout + clock.delay + 64
    ack_port = [False] * (end + 2)
    synced = lambda cycle: cycle >= SYNC_STAGES and ack_port[cycle - SYNC_STAGES]

    request = False
    high_cycles = 0
    handshake_open = False
    ack_seen = False
    low_cycles = 0
    requested = set()
    acked = set()
    timed_out = set()
    errors = requests = 0
    last_fall = closed = -1

    for cycle in range(end):
        # Request level in this cycle from the previous cycle
        if cycle > 0:
            previous = cycle - 1
            if request:
                if synced(previous):
                    request = False
                    acked.add(window_of.get(previous, -1))
                elif timeout and high_cycles >= timeout:
                    request = False
                    timed_out.add(window_of.get(previous, -1))
                    errors += 1
                elif cycle not in window_of:
                    request = False
                if not request:
                    last_fall = cycle
            else:
                index = window_of.get(cycle)
                match = index is not None and (cycle - starts[index] + first_phase) % 2 == 0
                if (match and index not in requested and not synced(previous)
                        and not handshake_open):
                    request = True
                    requests += 1
                    requested.add(index)
                    handshake_open = True
                    ack_seen = False
                    high_cycles = 0
                    low_cycles = 0
        high_cycles = high_cycles + 1 if request else 0

        # Handshake completion or release in this cycle
        if handshake_open:
            if synced(cycle):
                ack_seen = True
            if not request:
                low_cycles += 1
                if not synced(cycle) and ack_seen:
                    handshake_open = False
                    closed = cycle
                elif timeout and low_cycles >= timeout:
                    handshake_open = False
                    closed = cycle
                    errors += 1

        # Window end without an acknowledge
        for index, first in enumerate(starts):
            if cycle == first + window - 1 and index not in acked and index not in timed_out:
                if not (request and synced(cycle)):
                    errors += 1

        # Clock controller edge at the end of this cycle
        ack_port[cycle + 1] = clock.step(request)

    # Only a handshake without a timeout may stay open
    if handshake_open and timeout:
        raise ValueError("handshake still open at the end of the model run")
    return StreamCapture(errors, requests, len(acked - {-1}), last_fall, closed)
