"""Slice hash, set index and tag of a line address."""

from .messages import LINE_ADDR_W


def slice_hash16(line):
    folded = 0
    for group in range(LINE_ADDR_W // 4):
        folded ^= (line >> (4 * group)) & 0xF
    return folded


def log2(value):
    bits = value.bit_length() - 1
    if value != 1 << bits:
        raise ValueError(f"{value} is not a power of two")
    return bits


class AddressMap:
    def __init__(self, num_slices=16, sets=2048):
        self.num_slices = num_slices
        self.sets = sets
        self.slice_bits = log2(num_slices)
        self.set_bits = log2(sets)

    def slice_of(self, line):
        hash16 = slice_hash16(line)
        if self.slice_bits == 0:
            return 0
        if self.slice_bits == 1:
            return bin(hash16).count("1") & 1
        if self.slice_bits == 2:
            return (hash16 >> 2) ^ (hash16 & 3)
        return hash16

    def set_of(self, line):
        return (line >> self.slice_bits) & (self.sets - 1)

    def tag_of(self, line):
        return line >> (self.slice_bits + self.set_bits)

    def line_of(self, slice_index, set_index, tag):
        """The unique line with this slice, set and tag."""
        upper = (tag << (self.slice_bits + self.set_bits)) | (set_index << self.slice_bits)
        for low in range(1 << self.slice_bits):
            if self.slice_of(upper | low) == slice_index:
                return upper | low
        raise AssertionError("no line address folds to this slice")

    def lines_in_set(self, slice_index, set_index, count, first_tag=1):
        return [self.line_of(slice_index, set_index, first_tag + n) for n in range(count)]
