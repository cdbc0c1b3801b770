# Scan cells and fail entries

# Chain c position k leaves the tile on scan_out[c] in shift slot k of the next pattern,
# so the node compares it in shift cycle k on channel c of that pattern. Pattern q of a
# fail entry therefore names the pattern that unloads the cell, which holds the response
# captured at the end of pattern q - 1 (the reset contents for q = 0).

from tile import CHAIN_LENGTH, CHAINS


def entry_of_cell(pattern, chain, position):
    """(pattern, shift cycle, channel bit) at which the node compares one scan cell."""
    if not 0 <= chain < CHAINS or not 0 <= position < CHAIN_LENGTH:
        raise ValueError(f"no scan cell at chain {chain} position {position}")
    return pattern, position, 1 << chain


def cells_of_entry(pattern, cycle, channels):
    """Scan cells (pattern, chain, position) named by one fail entry."""
    return [(pattern, chain, cycle) for chain in range(CHAINS) if (channels >> chain) & 1]


def failing_cells(good, faulty):
    """Cells whose unloaded value differs, from the samples of GateCore.run."""
    cells = []
    for pattern in range(len(good)):
        for position in range(CHAIN_LENGTH):
            differ = int(good[pattern][position]) ^ int(faulty[pattern][position])
            for chain in range(CHAINS):
                if (differ >> chain) & 1:
                    cells.append((pattern, chain, position))
    return cells


def fail_entries(cells):
    """Fail entries (pattern, shift cycle, channels) in the order the node logs them."""
    merged = {}
    for pattern, chain, position in cells:
        pattern, cycle, bit = entry_of_cell(pattern, chain, position)
        merged[(pattern, cycle)] = merged.get((pattern, cycle), 0) | bit
    return [(pattern, cycle, channels) for (pattern, cycle), channels in sorted(merged.items())]
