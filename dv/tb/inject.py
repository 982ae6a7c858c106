"""Error injection: the RegErrInject word and what an injected code word holds."""

from .messages import BEAT_BYTES

NONE = 0
TAG_ONE = 1
TAG_TWO = 2
DATA_TWO = 3
DATA_ONE = 4
TWO_BIT_KINDS = (TAG_TWO, DATA_TWO)

DATA_CODE_BITS = 72
DATA_BITS = 64
WORD_BYTES = 8
WORDS_PER_BEAT = 4

# fields of a tag code word, by their lowest bit
TAG_RRPV = 0
TAG_CLASS = 2
TAG_OWNER = 6
TAG_OWNER_VALID = 10
TAG_CORE_VALID = 11
TAG_STATE = 27
TAG_TAG = 29


def register(slice_index, kind, bit=0, word=0, beat=0):
    """RegErrInject value."""
    return slice_index | kind << 4 | bit << 8 | word << 16 | beat << 18


def log2(value):
    return value.bit_length() - 1


def tag_bits(num_slices, sets):
    return 40 - log2(num_slices) - log2(sets)


def tag_code_bits(num_slices, sets):
    entry = tag_bits(num_slices, sets) + TAG_TAG
    return entry + (7 if entry <= 57 else 8)


def inverted(kind, bit, width):
    """Code word bits that an injection inverts."""
    if kind in TWO_BIT_KINDS:
        return [bit, (bit + 1) % width]
    return [bit]


def stored_line(data, kind, bit, word=0, beat=0):
    """Data bits of a line as the array holds them after a data injection."""
    stored = bytearray(data)
    for position in inverted(kind, bit, DATA_CODE_BITS):
        if position < DATA_BITS:
            offset = BEAT_BYTES * beat + WORD_BYTES * word + position // 8
            stored[offset] ^= 1 << (position % 8)
    return bytes(stored)
