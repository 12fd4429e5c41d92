"""Extended Hamming SECDED reference for the codeword {check, data}.

Data bit i sits at the i-th Hamming position, counting from 1, that is not a
power of two. check[j] is the parity bit at position 2**j and the top check
bit makes the parity of the whole codeword even.
"""


def hamming_width(data_width):
    width = 1
    while (1 << width) < data_width + width + 1:
        width += 1
    return width


def data_positions(data_width):
    positions = []
    position = 1
    while len(positions) < data_width:
        if position & (position - 1):
            positions.append(position)
        position += 1
    return positions


def encode(data, data_width):
    width = hamming_width(data_width)
    syndrome = 0
    for index, position in enumerate(data_positions(data_width)):
        if (data >> index) & 1:
            syndrome ^= position
    overall = bin(data).count("1") + bin(syndrome).count("1")
    return syndrome | ((overall & 1) << width)


def decode(data, check, data_width):
    """Return (corrected data, syndrome, single error, double error)."""
    width = hamming_width(data_width)
    positions = data_positions(data_width)
    hamming = 0
    for index, position in enumerate(positions):
        if (data >> index) & 1:
            hamming ^= position
    for bit in range(width):
        if (check >> bit) & 1:
            hamming ^= 1 << bit
    overall = (bin(data).count("1") + bin(check).count("1")) & 1
    syndrome = hamming | (overall << width)
    if not overall:
        return data, syndrome, False, hamming != 0
    if hamming > data_width + width:
        return data, syndrome, False, True
    if hamming in positions:
        data ^= 1 << positions.index(hamming)
    return data, syndrome, True, False
