def toeplitz(key, key_bits, data, data_bits, out_bits):
    """Keyed Toeplitz hash, bit 0 of each string being its most significant bit."""
    if key_bits < data_bits + out_bits - 1:
        raise ValueError("key too short for the input and output widths")
    mask = (1 << out_bits) - 1
    result = 0
    for index in range(data_bits):
        if (data >> (data_bits - 1 - index)) & 1:
            result ^= (key >> (key_bits - index - out_bits)) & mask
    return result


def toeplitz_bytes(key_bytes, data_bytes, out_bits=32):
    key = int.from_bytes(key_bytes, "big")
    data = int.from_bytes(data_bytes, "big")
    return toeplitz(key, 8 * len(key_bytes), data, 8 * len(data_bytes), out_bits)


def digest128(digest_key, address_a, address_b):
    return toeplitz(digest_key, 384, (address_a << 128) | address_b, 256, 128)
