#!/usr/bin/env python3
"""Write the ACL's test traffic as pcaps, with .meta files as gen_pcaps.py writes them."""

import argparse
import ipaddress
import os
import random
import sys

from scapy.all import (ICMP, IP, TCP, UDP, Dot1AD, Dot1Q, Ether, IPv6,
                       IPv6ExtHdrDestOpt, IPv6ExtHdrFragment,
                       IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, PadN, Raw)
from scapy.layers.inet6 import ICMPv6EchoRequest

from gen_pcaps import MAC_DST, MAC_SRC, Capture, add_vlans, pad

SRC4, DST4 = "10.1.2.3", "192.168.0.1"
SRC6, DST6 = "2001:db8:1::10", "2001:db8:2::20"

# Prefixes and ranges whose edges the edge trace aims at. The harness holds
# the same list as rules.
EDGE_PREFIXES = ["10.0.0.0/8", "192.168.1.0/24", "172.16.5.4/32", "0.0.0.0/0", "2001:db8::/32",
                 "2001:db8:0:1::/64", "2001:db8:0:1:8000::/65", "::/0", "fe80::1/128"]
EDGE_RANGES = [(1000, 2000), (0, 0), (65535, 65535), (1, 65534), (22, 22), (1024, 65535)]


def l4_layer(proto, sport=40000, dport=22):
    if proto == "tcp":
        return TCP(sport=sport, dport=dport, flags="S")
    if proto == "udp":
        return UDP(sport=sport, dport=dport)
    return None


def ext_header(kind, length=8, offset=0):
    """An IPv6 extension header of `length` bytes, padded with PadN."""
    if kind == 44:
        return IPv6ExtHdrFragment(offset=offset, m=1, id=0x1234)
    if kind == 43:
        # Type 0 routing header with (length - 8) / 16 addresses
        return IPv6ExtHdrRouting(type=0, addresses=["2001:db8::%x" % i for i in range(1, (length - 8) // 16 + 1)])
    options = [PadN(optdata=b"\0" * (length - 4))]
    return IPv6ExtHdrHopByHop(options=options) if kind == 0 else IPv6ExtHdrDestOpt(options=options)


def ipv6_frame(chain, proto="tcp", vlans=(), payload=16, next_header=None):
    packet = add_vlans(Ether(dst=MAC_DST, src=MAC_SRC), vlans) / IPv6(src=SRC6, dst=DST6)
    for kind, length, offset in chain:
        packet = packet / ext_header(kind, length, offset)
    layer = l4_layer(proto)
    if layer is not None:
        packet = packet / layer
    elif next_header is not None:
        # Final next header set on the last header in the chain
        (packet.lastlayer() if chain else packet[IPv6]).nh = next_header
    return pad(bytes(packet / Raw(bytes(range(payload)))))


def ipv4_frame(proto="tcp", vlans=(), frag=0, flags=0, protocol=None, options=0, sport=40000, dport=22,
               src=SRC4, dst=DST4):
    fields = dict(src=src, dst=dst, frag=frag, flags=flags)
    if protocol is not None:
        fields["proto"] = protocol
    if options:
        fields["options"] = [b"\x01" * (4 * options)]
    packet = add_vlans(Ether(dst=MAC_DST, src=MAC_SRC), vlans) / IP(**fields)
    layer = l4_layer(proto, sport, dport)
    if layer is not None and frag == 0:
        packet = packet / layer
    return pad(bytes(packet / Raw(b"\xa5" * 16)))


# CASES
def case_acl_vlan(capture, rng):
    for tags in range(4):
        for tpid in (0x8100, 0x88A8):
            vlans = tuple((tpid if i + 1 < tags else 0x8100, 100 + i) for i in range(tags))
            for proto in ("tcp", "udp"):
                capture.add(ipv4_frame(proto, vlans), port=rng.randrange(4), label=f"vlan{tags}_v4_{proto}")
                capture.add(ipv6_frame([], proto, vlans), port=rng.randrange(4), label=f"vlan{tags}_v6_{proto}")
            packet = add_vlans(Ether(dst=MAC_DST, src=MAC_SRC), vlans)
            (packet.lastlayer() if vlans else packet).type = 0x0806
            capture.add(pad(bytes(packet / Raw(bytes(28)))), port=rng.randrange(4), label=f"vlan{tags}_arp")


def case_acl_ext(capture, rng):
    # Each header alone, of each length, before TCP, UDP and ICMPv6
    for kind in (0, 43, 44, 60):
        for length in ((8,) if kind == 44 else (8, 24, 56)):
            for proto in ("tcp", "udp", None):
                capture.add(ipv6_frame([(kind, length, 0)], proto, next_header=58), port=rng.randrange(4),
                            label=f"ext{kind}_{length}_{proto or 'icmp6'}")

    # Chains at the limit, below it and past it, in random orders
    for target, label in ((56, "chain_at_limit"), (48, "chain_below_limit"), (64, "chain_past_limit"),
                          (72, "chain_past_limit")):
        for _ in range(8):
            chain, used = [], 0
            while used < target:
                kind = rng.choice((0, 43, 44, 60))
                length = 8 if kind == 44 else 8 * rng.randint(1, min(3, (target - used) // 8))
                if kind == 43:
                    length = 8 + 16 * ((length - 8) // 16)
                chain.append((kind, length, 0))
                used += length
            capture.add(ipv6_frame(chain, rng.choice(("tcp", "udp"))), port=rng.randrange(4), label=label)

    # One header across byte 56
    capture.add(ipv6_frame([(60, 48, 0), (0, 16, 0)]), label="header_across_limit")
    capture.add(ipv6_frame([(0, 64, 0)]), label="one_header_past_limit")
    capture.add(ipv6_frame([(0, 56, 0)]), label="one_header_at_limit")


def case_acl_frag(capture, rng):
    for proto in ("tcp", "udp"):
        for offset in (0, 1, 185, 8191):
            capture.add(ipv4_frame(proto, frag=offset, flags=1), port=rng.randrange(4),
                        label=f"v4_frag{offset}_{proto}")
            capture.add(ipv6_frame([(44, 8, offset)], proto), port=rng.randrange(4), label=f"v6_frag{offset}_{proto}")
            capture.add(ipv6_frame([(0, 8, 0), (44, 8, offset), (60, 16, 0)], proto), port=rng.randrange(4),
                        label=f"v6_chain_frag{offset}_{proto}")
    capture.add(ipv4_frame("tcp", flags=2), label="v4_df")


def case_acl_no_l4(capture, rng):
    base = Ether(dst=MAC_DST, src=MAC_SRC)
    capture.add(pad(bytes(base / IP(src=SRC4, dst=DST4) / ICMP() / Raw(b"p" * 8))), label="v4_icmp")
    for protocol in (2, 47, 50, 51, 132):
        capture.add(ipv4_frame(None, protocol=protocol), label=f"v4_proto{protocol}")
    capture.add(pad(bytes(base / IPv6(src=SRC6, dst=DST6) / ICMPv6EchoRequest())), label="v6_icmp")
    for next_header in (59, 50, 51, 132):
        capture.add(ipv6_frame([], None, next_header=next_header), label=f"v6_next{next_header}")


def case_acl_unparsed(capture, rng):
    base = Ether(dst=MAC_DST, src=MAC_SRC)
    good4 = bytes(IP(src=SRC4, dst=DST4) / TCP(sport=1, dport=2) / Raw(b"a" * 20))
    good6 = bytes(IPv6(src=SRC6, dst=DST6) / TCP(sport=1, dport=2) / Raw(b"b" * 20))
    for version in (0, 5, 6, 15):
        data = bytearray(good4)
        data[0] = (version << 4) | (data[0] & 0x0F)
        capture.add(pad(bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=0x0800)) + bytes(data)), label=f"v4_version{version}")
    for ihl in (0, 1, 4):
        data = bytearray(good4)
        data[0] = 0x40 | ihl
        capture.add(pad(bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=0x0800)) + bytes(data)), label=f"v4_ihl{ihl}")
    for version in (0, 4, 7):
        data = bytearray(good6)
        data[0] = (version << 4) | (data[0] & 0x0F)
        capture.add(pad(bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=0x86DD)) + bytes(data)), label=f"v6_version{version}")
    three = base / Dot1Q(vlan=1) / Dot1Q(vlan=2) / Dot1Q(vlan=3) / IP(src=SRC4, dst=DST4) / TCP(sport=5, dport=6)
    capture.add(pad(bytes(three)), port=3, label="three_tags")
    for ethertype in (0x0806, 0x88CC, 0x8847, 0x9100, 0x86DC):
        capture.add(pad(bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=ethertype) / Raw(bytes(46)))),
                    label=f"non_ip_{ethertype:04x}")


def case_acl_cut(capture, rng):
    tcp4 = bytes(Ether(dst=MAC_DST, src=MAC_SRC) / IP(src=SRC4, dst=DST4) / TCP(sport=1111, dport=2222) / Raw(b"x" * 40))
    tcp6 = ipv6_frame([(60, 16, 0)], "tcp", payload=40)
    for cut in (10, 13, 14, 20, 33, 34, 35, 36, 37, 38, 40):
        capture.add(tcp4[:cut], label=f"v4_cut{cut}")
    for cut in (14, 40, 53, 54, 55, 57, 60, 70, 71, 72, 73, 74):
        capture.add(tcp6[:cut], label=f"v6_cut{cut}")


def edge_addresses(prefix):
    network = ipaddress.ip_network(prefix)
    first = int(network.network_address)
    last = int(network.broadcast_address)
    top = (1 << network.max_prefixlen) - 1
    values = [first, last, (first - 1) & top, (last + 1) & top]
    return [ipaddress.ip_address(value) if network.version == 4 else ipaddress.IPv6Address(value) for value in values]


def case_acl_edges(capture, rng):
    # Around each prefix, on each side, with ports inside a wide range
    for prefix in EDGE_PREFIXES:
        version = ipaddress.ip_network(prefix).version
        for address in edge_addresses(prefix):
            for side in ("src", "dst"):
                src, dst = (str(address), DST4 if version == 4 else DST6) if side == "src" else \
                    (SRC4 if version == 4 else SRC6, str(address))
                if version == 4:
                    capture.add(ipv4_frame("tcp", src=src, dst=dst), port=rng.randrange(4), label=f"edge_{prefix}")
                else:
                    packet = Ether(dst=MAC_DST, src=MAC_SRC) / IPv6(src=src, dst=dst) / TCP(sport=40000, dport=22)
                    capture.add(pad(bytes(packet)), port=rng.randrange(4), label=f"edge_{prefix}")
    # Around each range end, on both ports, TCP and UDP
    for low, high in EDGE_RANGES:
        for value in (low - 1, low, high, high + 1):
            if not 0 <= value <= 0xFFFF:
                continue
            for proto in ("tcp", "udp"):
                capture.add(ipv4_frame(proto, sport=value, dport=80), port=rng.randrange(4), label=f"edge_sport{value}")
                capture.add(ipv4_frame(proto, sport=40000, dport=value), port=rng.randrange(4),
                            label=f"edge_dport{value}")


CASES = {name[len("case_"):]: function for name, function in globals().items() if name.startswith("case_acl_")}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    names = args.names or sorted(CASES)
    unknown = [name for name in names if name not in CASES]
    if unknown:
        sys.exit(f"unknown case: {' '.join(unknown)}")
    for name in names:
        rng = random.Random(f"{args.seed}:{name}")
        capture = Capture()
        CASES[name](capture, rng)
        capture.write(os.path.join(args.out, name + ".pcap"))
        print(f"{name}: {len(capture.frames)} frames")


if __name__ == "__main__":
    main()
