import ipaddress
import random

import pytest

from cro_model.toeplitz import digest128, toeplitz, toeplitz_bytes

# standard 40-byte rss key and the ipv4 verification vectors
RSS_KEY = bytes([
    0x6d, 0x5a, 0x56, 0xda, 0x25, 0x5b, 0x0e, 0xc2, 0x41, 0x67, 0x25, 0x3d, 0x43, 0xa3, 0x8f,
    0xb0, 0xd0, 0xca, 0x2b, 0xcb, 0xae, 0x7b, 0x30, 0xb4, 0x77, 0xcb, 0x2d, 0xa3, 0x80, 0x30,
    0xf2, 0x0c, 0x6a, 0x42, 0xb7, 0x3b, 0xbe, 0xac, 0x01, 0xfa,
])

VECTORS = [
    ("66.9.149.187", 2794, "161.142.100.80", 1766, 0x323e8fc2, 0x51ccc178),
    ("199.92.111.2", 14230, "65.69.140.83", 4739, 0xd718262a, 0xc626b0ea),
    ("24.19.198.95", 12898, "12.22.207.184", 38024, 0xd2d0a5de, 0x5c2b394a),
    ("38.27.205.30", 48228, "209.142.163.6", 2217, 0x82989176, 0xafc7327f),
    ("153.39.163.191", 44251, "202.188.127.2", 1303, 0x5d1809c5, 0x10e828a2),
]


@pytest.mark.parametrize("source, source_port, destination, destination_port, ip_hash, tcp_hash",
                         VECTORS)
def test_rss_ipv4(source, source_port, destination, destination_port, ip_hash, tcp_hash):
    addresses = ipaddress.IPv4Address(source).packed + ipaddress.IPv4Address(destination).packed
    ports = source_port.to_bytes(2, "big") + destination_port.to_bytes(2, "big")
    assert toeplitz_bytes(RSS_KEY, addresses) == ip_hash
    assert toeplitz_bytes(RSS_KEY, addresses + ports) == tcp_hash


def reference(key, key_bits, data, data_bits, out_bits):
    # bit string form of the definition, written separately from the model
    key_string = format(key, f"0{key_bits}b")
    data_string = format(data, f"0{data_bits}b")
    result = 0
    for index, bit in enumerate(data_string):
        if bit == "1":
            result ^= int(key_string[index:index + out_bits], 2)
    return result


def test_digest_matches_definition():
    rng = random.Random(7)
    for _ in range(50):
        key = rng.getrandbits(384)
        address_a = rng.getrandbits(128)
        address_b = rng.getrandbits(128)
        data = (address_a << 128) | address_b
        assert digest128(key, address_a, address_b) == reference(key, 384, data, 256, 128)


def test_linearity():
    rng = random.Random(8)
    key = rng.getrandbits(384)
    for _ in range(20):
        first = rng.getrandbits(256)
        second = rng.getrandbits(256)
        combined = toeplitz(key, 384, first ^ second, 256, 128)
        parts = toeplitz(key, 384, first, 256, 128) ^ toeplitz(key, 384, second, 256, 128)
        assert combined == parts


def test_single_bits():
    key = (1 << 383) | 1
    assert digest128(key, 1 << 127, 0) == 1 << 127
    assert digest128(key, 0, 1) == 0
    assert toeplitz(key, 384, 1, 256, 128) == key >> 1 & ((1 << 128) - 1)
