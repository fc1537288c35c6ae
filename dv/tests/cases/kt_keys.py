"""Flow keys, set and tag hashes, and keys crafted to meet in one set."""

import ipaddress
import struct
import zlib

SET_BITS = 11
TAG_BITS = 24
KEY_BYTES = 38


def _crc32c_table():
    table = []
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = (crc >> 1) ^ 0x82F63B78 if crc & 1 else crc >> 1
        table.append(crc)
    return table


_CRC32C = _crc32c_table()


def crc32c(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc = _CRC32C[(crc ^ byte) & 0xFF] ^ (crc >> 8)
    return crc ^ 0xFFFFFFFF


def key_bytes(port, proto, src, dst, sport, dport):
    """Key as hashed: port, protocol, addresses (IPv4 right-aligned), L4 ports."""
    src_packed = ipaddress.ip_address(src).packed.rjust(16, b"\0")
    dst_packed = ipaddress.ip_address(dst).packed.rjust(16, b"\0")
    return (bytes([port & 3, proto]) + src_packed + dst_packed
            + struct.pack(">HH", sport, dport))


def set_of(key):
    return zlib.crc32(key) & ((1 << SET_BITS) - 1)


def tag_of(key):
    return crc32c(key) & ((1 << TAG_BITS) - 1)


# KEYS IN ONE SET
def ports_in_set(port, proto, src, dst, target_set, count, start=1024):
    """Source and destination ports that put the flow into target_set."""
    found = []
    sport = start
    while len(found) < count:
        for dport in (80, 443, 53, 8080):
            key = key_bytes(port, proto, src, dst, sport, dport)
            if set_of(key) == target_set:
                found.append((sport, dport))
                break
        sport += 1
        if sport > 0xFFFF:
            raise RuntimeError("port space exhausted")
    return found


def flows_in_sets(proto, sets, count, seed_src="10.1.0.0", dst="10.200.0.1"):
    """count IPv4 flows, each in one of the given sets, with distinct keys."""
    wanted = set(sets)
    flows = []
    base = int(ipaddress.ip_address(seed_src))
    dst_packed = ipaddress.ip_address(dst).packed.rjust(16, b"\0")
    host = 1
    while len(flows) < count:
        src = str(ipaddress.ip_address(base + host))
        prefix = bytes([0, proto]) + ipaddress.ip_address(src).packed.rjust(16, b"\0") + dst_packed
        for sport in range(1024, 1024 + 64):
            key = prefix + struct.pack(">HH", sport, 80)
            if set_of(key) in wanted:
                flows.append((src, dst, sport, 80))
                if len(flows) == count:
                    break
        host += 1
    return flows


# KEYS THAT SHARE SET AND TAG
def _hash_bits(key):
    return set_of(key) | (tag_of(key) << SET_BITS)


def alias_key(key, positions):
    """A different key with the same set and tag, flipping only bits at the
    given byte positions. The hashes are affine in the key bits, so a
    non-zero difference in the kernel of their linear part keeps both."""
    zero = bytes(KEY_BYTES)
    base = _hash_bits(zero)
    columns = []
    for position in positions:
        for bit in range(8):
            flip = bytearray(KEY_BYTES)
            flip[position] = 1 << bit
            columns.append((_hash_bits(bytes(flip)) ^ base, position, bit))
    width = SET_BITS + TAG_BITS

    # Gaussian elimination over GF(2), each column tracking its combination
    rows = [(value, 1 << index) for index, (value, _, _) in enumerate(columns)]
    pivots = {}
    kernel = None
    for value, combo in rows:
        for bit in reversed(range(width)):
            if not (value >> bit) & 1:
                continue
            if bit in pivots:
                value ^= pivots[bit][0]
                combo ^= pivots[bit][1]
            else:
                pivots[bit] = (value, combo)
                break
        if value == 0:
            kernel = combo
            break
    if kernel is None:
        raise RuntimeError("no aliasing difference in these positions")

    out = bytearray(key)
    for index, (_, position, bit) in enumerate(columns):
        if (kernel >> index) & 1:
            out[position] ^= 1 << bit
    return bytes(out)


def fields_of(key):
    """port, proto, src, dst, sport, dport of an IPv4 key."""
    src = str(ipaddress.ip_address(key[14:18]))
    dst = str(ipaddress.ip_address(key[30:34]))
    sport, dport = struct.unpack(">HH", key[34:38])
    return key[0], key[1], src, dst, sport, dport
