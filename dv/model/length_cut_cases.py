# Cut length pulse cases for the top-level testbench

import fuse
import mbist
import packets as pk
import redundancy as ra
import registers as rg
import repair_cases as rc

PULSE_WIDTH = 3
RESET_CYCLES = 8
PULSE_TIMEOUT = 8000
FIRST_STREAM = 61
SECOND_STREAM = 62
MEMORY_ROWS = 8
BOOT_READ_WORDS_MASK = 0xFFFF


def pulsed_bits(length):
    """Header bits that the length and its copy pulse, in programming order."""
    value = fuse.header(length, False) & ~(fuse.MARKER << 24)
    return [bit for bit in range(32) if value >> bit & 1]


def cut_header(length, bit, value):
    """Header left by a core reset in the pulse of one of its length bits."""
    pulsed = fuse.header(length, False) & ~(fuse.MARKER << 24)
    return (fuse.MARKER << 24) | (pulsed & ((1 << bit) - 1)) | (value << bit)


def check_walk(case, flags, walk):
    """Status, reader and programmer registers after a boot, from the model's walk."""
    truncated = walk["truncated"]
    loaded = len(walk["sessions"])
    status = rg.STATUS_REPAIR_DONE
    status |= rg.STATUS_BOOT_BAD_SESSION if walk["bad"] else 0
    status |= rg.STATUS_BOOT_TRUNCATED if truncated else 0
    status |= rg.STATUS_MERGE_FLAGGED if flags else 0
    case.out.apb_read(rg.STATUS, status,
                      rg.STATUS_REPAIR_DONE | rg.STATUS_BOOT_BAD_SESSION
                      | rg.STATUS_BOOT_TRUNCATED | rg.STATUS_MERGE_FLAGGED)

    boot = rg.BOOT_WALK_CHECKED | rg.BOOT_FUSE_RELEASED | rg.BOOT_LOADED
    boot |= rg.BOOT_BAD_SESSION if walk["bad"] else 0
    boot |= rg.BOOT_TRUNCATED if truncated else 0
    boot |= rg.BOOT_MERGE_FLAGGED if flags else 0
    case.out.apb_read(rg.BOOT_STATUS, boot, rg.BOOT_STATUS_MASK)
    case.out.apb_read(rg.BOOT_SESSIONS, (loaded + walk["bad"]) | (loaded << 8)
                      | (walk["bad"] << 16) | (walk["skipped"] << 24))
    case.out.apb_read(rg.BOOT_NEXT_FREE,
                      walk["next_free"] | (rg.BOOT_APPENDS_BLOCKED if truncated else 0))
    case.out.apb_read(rg.BOOT_READ_WORDS, walk["read_words"], BOOT_READ_WORDS_MASK)

    # The programmer's next free word is only given for a walk that allows appends
    case.out.apb_read(rg.PROG_STATUS, rg.PROG_BLOCKED if truncated else 0,
                      rg.PROG_BUSY | rg.PROG_DONE | rg.PROG_BLOCKED)
    if not truncated:
        case.out.apb_read(rg.PROG_NEXT_FREE, walk["next_free"])


def boot_and_check(case, reset_step=None):
    merged, flags, walk = case.boot_image(reset_step=reset_step)
    case.finish_boot(check_table=False)
    check_walk(case, flags, walk)
    return merged, walk


def mbist_second(case, rect, program):
    """MBIST on the second session's tiles after a core reset, which clears their program."""
    for index in case.chip.members(rect):
        case.write_geometry(index)
    case.write_program(rect, program, case.control_enable)
    case.out.wait_drain(8000)
    case.run_mbist(SECOND_STREAM, rect, program)


def length_cut_case(build):
    case = rc.RepairScenario(f"length_cut_{build.name}", build, [0] * build.tiles,
                             "core resets in the pulses of every length bit of a session, "
                             "the cut bit left at 0 and at 1, and the boots after them",
                             2011, 4000000)
    first_rect = pk.Rect(0, 0, 0, 0, pk.TYPE_ANY)
    second_rect = pk.Rect(1, 0, 3, 1, pk.TYPE_ANY)
    program = mbist.march_c_minus(mbist.CHECKERBOARD)

    # Blank boot, and faulty memories on the tiles of both sessions
    boot_and_check(case)
    case.budget(0xFFFF)
    enables = {}
    for index in case.chip.members(first_rect) + case.chip.members(second_rect):
        layout = rc.repairable_layout(case.rng, rows=MEMORY_ROWS)
        case.configure_memories(index, layout)
        enables[index] = sum(1 << memory for memory in layout)
    case.set_enables(enables)

    # First session, programmed and committed
    case.write_program(first_rect, program, enables)
    case.out.wait_drain(8000)
    case.run_mbist(FIRST_STREAM, first_rect, program)
    case.fuse_timing(PULSE_WIDTH)
    first_words, first_start = case.program_session()
    assert first_start == 0

    # The second session holds the repairs of the other tiles, found again after every reset
    second_fields = {}
    for index in case.chip.members(second_rect):
        run = ra.run_tile(case.memories[index], program, enables[index], 0)
        second_fields[index] = run.repair_field
    second_words = fuse.session_words(second_fields, build.tiles)
    second_start = len(first_words)
    length = len(second_words)
    bits = pulsed_bits(length)
    first_image = case.image[:second_start]

    # Reset in the pulse of every length and copy bit, the bit left at 0 and then at 1
    cuts = 0
    skipped = 0
    for value in (0, 1):
        for bit in bits:
            case.out.fuse_clear()
            case.image = [0] * build.fuse_words
            case.load_image(first_image)
            first_merged, walk = boot_and_check(case)
            assert len(walk["sessions"]) == 1 and walk["next_free"] == second_start
            mbist_second(case, second_rect, program)
            assert fuse.session_words(case.signature_fields(), build.tiles) == second_words

            # Start the second session and reset in the pulse; every other word is written by then
            case.fuse_timing(PULSE_WIDTH)
            case.out.fuse_cut_value(value)
            case.start_program()
            header = cut_header(length, bit, value)
            case.image[second_start:second_start + length] = [header] + second_words[1:]
            delay = 1 + cuts % (PULSE_WIDTH - 1)
            address = 32 * second_start + bit
            cuts += 1

            def reset_step():
                case.out.reset_in_pulse(address, 1, delay, RESET_CYCLES, PULSE_TIMEOUT)

            merged, walk = boot_and_check(case, reset_step)
            assert merged == first_merged
            case.out.fuse_compare(0, case.image[:second_start + length + 1])

            if walk["truncated"]:
                # Appends are blocked, so a start with repairs to write is refused
                assert walk["next_free"] == second_start
                mbist_second(case, second_rect, program)
                case.fuse_timing(PULSE_WIDTH)
                case.start_program()
                case.wait_program(rg.PROG_DONE | rg.PROG_REFUSED | rg.PROG_BLOCKED
                                  | rg.prog_cause(rg.CAUSE_NO_LENGTH))
                case.out.fuse_compare(0, case.image[:second_start + length + 1])
            else:
                # A complete copy leaves an uncommitted session with a good length, skipped
                assert value == 1 and bit == bits[-1] and walk["skipped"] == 1
                assert walk["next_free"] == second_start + length
                mbist_second(case, second_rect, program)
                case.fuse_timing(PULSE_WIDTH)
                case.program_session()
                merged, walk = boot_and_check(case)
                assert len(walk["sessions"]) == 2 and walk["skipped"] == 1
                skipped += 1

    assert cuts == 2 * len(bits) and skipped == 1

    return case


CASES = {
    "length_cut": length_cut_case,
}

BUILD_LIST = {
    "length_cut": ["small"],
}
