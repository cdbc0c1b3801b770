# Tile scan model

CHAINS = 8
CHAIN_LENGTH = 38
SCAN_CELLS = CHAINS * CHAIN_LENGTH

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1

# Fields of the scan vector: name -> (low bit, width)
FIELDS = {
    "add_a": (0, 32),
    "add_b": (32, 32),
    "add_carry_in": (64, 1),
    "add_invert_b": (65, 1),
    "add_sum": (66, 32),
    "add_carry_out": (98, 1),
    "add_overflow": (99, 1),
    "add_zero": (100, 1),
    "shift_data": (101, 64),
    "shift_amount": (165, 6),
    "shift_mode": (171, 3),
    "shift_result": (174, 64),
    "mul_a": (238, 16),
    "mul_b": (254, 16),
    "mul_a_signed": (270, 1),
    "mul_b_signed": (271, 1),
    "mul_product": (272, 32),
}


def get_field(vector, name):
    low, width = FIELDS[name]
    return (vector >> low) & ((1 << width) - 1)


def set_field(vector, name, value):
    low, width = FIELDS[name]
    mask = ((1 << width) - 1) << low
    return (vector & ~mask) | ((value << low) & mask)


def add(a, b, carry_in, invert_b):
    b_eff = (~b & MASK32) if invert_b else b
    total = a + b_eff + carry_in
    result = total & MASK32
    carry_out = (total >> 32) & 1
    overflow = int(((a >> 31) == (b_eff >> 31)) and ((result >> 31) != (a >> 31)))
    return result, carry_out, overflow, int(result == 0)


def shift(data, amount, mode):
    right = mode & 1
    rotate = (mode >> 1) & 1
    extend = (mode >> 2) & 1
    if rotate:
        if amount == 0:
            return data
        if right:
            return ((data >> amount) | (data << (64 - amount))) & MASK64
        return ((data << amount) | (data >> (64 - amount))) & MASK64
    if right:
        result = data >> amount
        if extend and (data >> 63) & 1:
            result |= (MASK64 << (64 - amount)) & MASK64 if amount else 0
        return result
    result = (data << amount) & MASK64
    if extend and data & 1:
        result |= (1 << amount) - 1
    return result


def signed(value, width, is_signed):
    if is_signed and (value >> (width - 1)) & 1:
        return value - (1 << width)
    return value


def multiply(a, b, a_signed, b_signed):
    return (signed(a, 16, a_signed) * signed(b, 16, b_signed)) & MASK32


def capture_vector(vector):
    # Replace the result fields with the results of the operand fields.
    total, carry, overflow, zero = add(get_field(vector, "add_a"), get_field(vector, "add_b"),
                                       get_field(vector, "add_carry_in"),
                                       get_field(vector, "add_invert_b"))
    vector = set_field(vector, "add_sum", total)
    vector = set_field(vector, "add_carry_out", carry)
    vector = set_field(vector, "add_overflow", overflow)
    vector = set_field(vector, "add_zero", zero)
    vector = set_field(vector, "shift_result",
                       shift(get_field(vector, "shift_data"), get_field(vector, "shift_amount"),
                             get_field(vector, "shift_mode")))
    vector = set_field(vector, "mul_product",
                       multiply(get_field(vector, "mul_a"), get_field(vector, "mul_b"),
                                get_field(vector, "mul_a_signed"), get_field(vector, "mul_b_signed")))
    return vector


def vector_to_chains(vector):
    mask = (1 << CHAIN_LENGTH) - 1
    return [(vector >> (CHAIN_LENGTH * chain)) & mask for chain in range(CHAINS)]


def chains_to_vector(chains):
    vector = 0
    for chain, value in enumerate(chains):
        vector |= value << (CHAIN_LENGTH * chain)
    return vector


def load_slots(vector):
    # Scan-in bytes of a 38-slot pattern that leaves the vector in the chains.
    chains = vector_to_chains(vector)
    return [sum(((chains[chain] >> slot) & 1) << chain for chain in range(CHAINS))
            for slot in range(CHAIN_LENGTH)]


class TileScan:
    """Scan chains of one tile, all cells known after reset."""

    def __init__(self):
        self.chains = [0] * CHAINS

    def reset(self):
        self.chains = [0] * CHAINS

    def key(self):
        return tuple(self.chains)

    def copy(self):
        other = TileScan()
        other.chains = list(self.chains)
        return other

    def shift(self, scan_in):
        out = 0
        for chain in range(CHAINS):
            out |= (self.chains[chain] & 1) << chain
            self.chains[chain] = (self.chains[chain] >> 1) | (((scan_in >> chain) & 1)
                                                              << (CHAIN_LENGTH - 1))
        return 0xFF, out

    def capture(self):
        self.chains = vector_to_chains(capture_vector(chains_to_vector(self.chains)))
