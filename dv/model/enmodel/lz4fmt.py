"""LZ4 block format: sequence encoding and a plain decoder."""

MIN_MATCH = 4
LAST_LITERALS = 5
MF_LIMIT = 12
MAX_OFFSET = 65535


def _length_bytes(out, value):
    while value >= 255:
        out.append(255)
        value -= 255
    out.append(value)


def encode_sequences(block, sequences):
    """Block bytes from (literal_start, literal_length, offset, match_length) tuples.

    The final literals run from the end of the last match to the end of the block.
    """
    out = bytearray()
    position = 0
    for start, literals, offset, match in sequences:
        assert start == position and match >= MIN_MATCH and 1 <= offset <= MAX_OFFSET
        token_literals = min(literals, 15)
        token_match = min(match - MIN_MATCH, 15)
        out.append(token_literals << 4 | token_match)
        if literals >= 15:
            _length_bytes(out, literals - 15)
        out += block[start:start + literals]
        out += bytes((offset & 0xFF, offset >> 8))
        if match - MIN_MATCH >= 15:
            _length_bytes(out, match - MIN_MATCH - 15)
        position = start + literals + match
    literals = len(block) - position
    out.append(min(literals, 15) << 4)
    if literals >= 15:
        _length_bytes(out, literals - 15)
    out += block[position:]
    return bytes(out)


def decode(payload, size_hint=None):
    out = bytearray()
    src = bytes(payload)
    index = 0
    while True:
        token = src[index]
        index += 1
        literals = token >> 4
        if literals == 15:
            while True:
                extra = src[index]
                index += 1
                literals += extra
                if extra != 255:
                    break
        out += src[index:index + literals]
        index += literals
        if index >= len(src):
            break
        offset = src[index] | src[index + 1] << 8
        index += 2
        match = token & 15
        if match == 15:
            while True:
                extra = src[index]
                index += 1
                match += extra
                if extra != 255:
                    break
        match += MIN_MATCH
        if offset == 0 or offset > len(out):
            raise ValueError("bad offset")
        start = len(out) - offset
        for step in range(match):
            out.append(out[start + step])
    return bytes(out)


# decompressor error codes
ERR_OK = 0
ERR_OFFSET_ZERO = 1
ERR_OFFSET_FAR = 2
ERR_INPUT_SHORT = 3
ERR_OUTPUT_LONG = 4
ERR_OUTPUT_SHORT = 5


def _read_length(src, index, value):
    """Adds the extension bytes of a 15 length field; None when the payload ends inside them."""
    while True:
        if index >= len(src):
            return None, index
        extra = src[index]
        index += 1
        value += extra
        if extra != 255:
            return value, index


def decode_block(payload, ulen):
    """Decoded bytes and the decompressor error code of one block of expected length ulen."""
    src = bytes(payload)
    out = bytearray()
    index = 0
    while True:
        if index >= len(src):
            return bytes(out), ERR_INPUT_SHORT
        token = src[index]
        index += 1
        literals = token >> 4
        if literals == 15:
            literals, index = _read_length(src, index, literals)
            if literals is None:
                return bytes(out), ERR_INPUT_SHORT
        if index + literals > len(src):
            return bytes(out), ERR_INPUT_SHORT
        if len(out) + literals > ulen:
            return bytes(out), ERR_OUTPUT_LONG
        out += src[index:index + literals]
        index += literals
        if index == len(src):
            return bytes(out), ERR_OK if len(out) == ulen else ERR_OUTPUT_SHORT
        if index + 2 > len(src):
            return bytes(out), ERR_INPUT_SHORT
        offset = src[index] | src[index + 1] << 8
        index += 2
        if offset == 0:
            return bytes(out), ERR_OFFSET_ZERO
        match = token & 15
        if match == 15:
            match, index = _read_length(src, index, match)
            if match is None:
                return bytes(out), ERR_INPUT_SHORT
        match += MIN_MATCH
        if offset > len(out):
            return bytes(out), ERR_OFFSET_FAR
        if len(out) + match > ulen:
            return bytes(out), ERR_OUTPUT_LONG
        start = len(out) - offset
        if offset >= match:
            out += out[start:start + match]
        else:
            for step in range(match):
                out.append(out[start + step])


def offset_positions(payload):
    """Payload index of the two offset bytes of every sequence, in order."""
    src = bytes(payload)
    positions = []
    index = 0
    while index < len(src):
        token = src[index]
        index += 1
        literals = token >> 4
        if literals == 15:
            literals, index = _read_length(src, index, literals)
        index += literals
        if index >= len(src):
            break
        positions.append(index)
        index += 2
        if token & 15 == 15:
            _, index = _read_length(src, index, 15)
    return positions
