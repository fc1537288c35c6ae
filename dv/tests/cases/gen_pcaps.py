#!/usr/bin/env python3
"""Write the top-level test traffic as pcaps, each with an optional .meta file.

A .meta line is "INDEX key=value ..." for frame INDEX (from 0). Keys:
port (TUSER of the first beat), keep_beat and keep (a keep value forced on
that beat), label (what the frame exercises).
"""

import argparse
import functools
import multiprocessing
import os
import random
import struct
import sys

from scapy.all import (ARP, GRE, ICMP, IP, TCP, UDP, Dot1AD, Dot1Q, Ether,
                       IPOption_NOP, IPv6, IPv6ExtHdrFragment,
                       IPv6ExtHdrHopByHop, Raw)
from scapy.layers.inet6 import ICMPv6EchoRequest

import kt_keys

MAC_DST = "02:00:00:00:00:01"
MAC_SRC = "02:00:00:00:00:02"
MIN_FRAME = 60


class Capture:
    """Frames with nanosecond timestamps and per-frame metadata."""

    def __init__(self):
        self.frames = []
        self.meta = []
        self.time_ns = 1_000_000

    def add(self, data, time_ns=None, **meta):
        if time_ns is None:
            self.time_ns += 1000
            time_ns = self.time_ns
        self.frames.append((time_ns, bytes(data)))
        self.meta.append(meta)

    def write(self, path):
        # Nanosecond pcap written directly, scapy's writer is slow for large traces
        with open(path, "wb") as handle:
            handle.write(struct.pack("<IHHiIII", 0xA1B23C4D, 2, 4, 0, 0, 65535, 1))
            for time_ns, data in self.frames:
                seconds, nanoseconds = divmod(time_ns, 1_000_000_000)
                handle.write(struct.pack("<IIII", seconds, nanoseconds, len(data), len(data)))
                handle.write(data)
        lines = []
        for index, meta in enumerate(self.meta):
            if meta:
                fields = " ".join(f"{key}={value}" for key, value in meta.items())
                lines.append(f"{index} {fields}\n")
        meta_path = path[:-len(".pcap")] + ".meta"
        if lines:
            with open(meta_path, "w") as handle:
                handle.writelines(lines)
        elif os.path.exists(meta_path):
            os.remove(meta_path)


# FRAME BUILDERS
def pad(data):
    return data + bytes(max(0, MIN_FRAME - len(data)))


def payload_bytes(kind, size, rng):
    if kind == "zero":
        return bytes(size)
    if kind == "ones":
        return b"\xff" * size
    if kind == "alt":
        return b"\x55" * size
    if kind == "alt2":
        return b"\x33" * size
    if kind == "nibble":
        return b"\x0f" * size
    if kind == "text":
        return (b"GET /index.html HTTP/1.1\r\nHost: example\r\n" * 40)[:size]
    return bytes(rng.getrandbits(8) for _ in range(size))


@functools.lru_cache(maxsize=65536)
def tcp4(src, dst, sport, dport, size, fill=0, flags="A", options=()):
    data = bytes([(fill + i) & 0xFF for i in range(size)]) if fill >= 0 else bytes(size)
    packet = (Ether(dst=MAC_DST, src=MAC_SRC) / IP(src=src, dst=dst)
              / TCP(sport=sport, dport=dport, flags=flags, options=list(options)) / Raw(data))
    return pad(bytes(packet))


@functools.lru_cache(maxsize=65536)
def udp4(src, dst, sport, dport, size, fill=0):
    data = bytes([(fill + i) & 0xFF for i in range(size)])
    packet = Ether(dst=MAC_DST, src=MAC_SRC) / IP(src=src, dst=dst) / UDP(sport=sport, dport=dport) / Raw(data)
    return pad(bytes(packet))


def tcp4_payload(src, dst, sport, dport, data, vlans=(), **ip_fields):
    packet = Ether(dst=MAC_DST, src=MAC_SRC)
    packet = add_vlans(packet, vlans)
    packet = packet / IP(src=src, dst=dst, **ip_fields) / TCP(sport=sport, dport=dport, flags="PA") / Raw(data)
    return pad(bytes(packet))


def udp4_payload(src, dst, sport, dport, data, vlans=()):
    packet = add_vlans(Ether(dst=MAC_DST, src=MAC_SRC), vlans)
    packet = packet / IP(src=src, dst=dst) / UDP(sport=sport, dport=dport) / Raw(data)
    return pad(bytes(packet))


def add_vlans(packet, vlans):
    for tpid, vid in vlans:
        packet = packet / (Dot1AD(vlan=vid) if tpid == 0x88A8 else Dot1Q(vlan=vid))
    return packet


def with_length(frame, total_length, ip_offset=14):
    """A frame whose IPv4 total length says total_length, checksum redone."""
    data = bytearray(frame)
    struct.pack_into(">H", data, ip_offset + 2, total_length)
    ihl = (data[ip_offset] & 0x0F) * 4
    struct.pack_into(">H", data, ip_offset + 10, 0)
    checksum = 0
    for i in range(0, ihl, 2):
        checksum += (data[ip_offset + i] << 8) | data[ip_offset + i + 1]
    while checksum >> 16:
        checksum = (checksum & 0xFFFF) + (checksum >> 16)
    struct.pack_into(">H", data, ip_offset + 10, ~checksum & 0xFFFF)
    return bytes(data)


def sized_tcp4(src, dst, sport, dport, ip_length, cut=None):
    """IPv4 TCP frame with the given IP length, optionally cut after cut bytes."""
    size = max(0, ip_length - 40)
    frame = tcp4(src, dst, sport, dport, size)
    if cut is not None and len(frame) > cut:
        frame = frame[:cut]
    return frame


# PARSER CASES
def case_smoke(capture, rng):
    capture.add(tcp4("10.0.0.1", "10.0.0.2", 1000, 80, 40), label="tcp")
    capture.add(tcp4("10.0.0.1", "10.0.0.2", 1000, 80, 100), label="tcp")
    capture.add(udp4("10.0.0.3", "10.0.0.4", 5353, 53, 20), label="udp")
    capture.add(tcp4("10.0.0.1", "10.0.0.2", 1000, 80, 0), label="tcp")
    capture.add(pad(bytes(Ether(dst=MAC_DST, src=MAC_SRC) / IP(src="10.0.0.5", dst="10.0.0.6") / ICMP())),
                label="icmp")
    capture.add(pad(bytes(Ether(dst="ff:ff:ff:ff:ff:ff", src=MAC_SRC) / ARP())), label="arp")
    capture.add(udp4("10.0.0.3", "10.0.0.4", 5353, 53, 300), label="udp")
    capture.add(tcp4("10.0.0.1", "10.0.0.2", 1000, 80, 1400), label="tcp")


def case_parser_vlan(capture, rng):
    stacks = [
        (),
        ((0x8100, 10),),
        ((0x88A8, 20),),
        ((0x88A8, 30), (0x8100, 31)),
        ((0x8100, 40), (0x8100, 41)),
        ((0x88A8, 50), (0x88A8, 51)),
        ((0x88A8, 60), (0x8100, 61), (0x8100, 62)),
        ((0x8100, 70), (0x8100, 71), (0x88A8, 72)),
    ]
    for depth, vlans in enumerate(stacks):
        for size in (0, 5, 40, 300):
            data = payload_bytes("random", size, rng)
            capture.add(tcp4_payload("10.1.0.1", "10.1.0.2", 2000 + depth, 80, data, vlans),
                        label=f"vlan{len(vlans)}_tcp")
            capture.add(udp4_payload("10.1.0.3", "10.1.0.4", 3000 + depth, 53, data, vlans),
                        label=f"vlan{len(vlans)}_udp")
        packet = add_vlans(Ether(dst=MAC_DST, src=MAC_SRC), vlans)
        packet = packet / IPv6(src="2001:db8::1", dst="2001:db8::2") / UDP(sport=4000 + depth, dport=53) / Raw(b"v6" * 10)
        capture.add(pad(bytes(packet)), label=f"vlan{len(vlans)}_ipv6")


def case_parser_ipv4_options(capture, rng):
    for words in range(0, 11):
        options = [IPOption_NOP()] * (4 * words)
        for proto in ("tcp", "udp"):
            data = payload_bytes("random", 20 + words, rng)
            l4 = TCP(sport=5000 + words, dport=80, flags="PA") if proto == "tcp" else UDP(sport=5000 + words, dport=53)
            packet = Ether(dst=MAC_DST, src=MAC_SRC) / IP(src="10.2.0.1", dst="10.2.0.2", options=options) / l4 / Raw(data)
            capture.add(pad(bytes(packet)), label=f"ihl{5 + words}_{proto}")

    # IHL 15 with a one-byte payload past two beats
    packet = Ether(dst=MAC_DST, src=MAC_SRC) / IP(src="10.2.0.3", dst="10.2.0.4", options=[IPOption_NOP()] * 40) / TCP(sport=1, dport=2) / Raw(b"Z")
    capture.add(pad(bytes(packet)), label="ihl15_tcp_1byte")


def case_parser_ipv6(capture, rng):
    src, dst = "2001:db8:1::10", "2001:db8:2::20"
    base = Ether(dst=MAC_DST, src=MAC_SRC)
    for size in (0, 3, 8, 31, 32, 33, 200):
        data = payload_bytes("random", size, rng)
        capture.add(pad(bytes(base / IPv6(src=src, dst=dst) / TCP(sport=6000 + size, dport=443, flags="PA") / Raw(data))),
                    label="ipv6_tcp")
        capture.add(pad(bytes(base / IPv6(src=src, dst=dst) / UDP(sport=6000 + size, dport=53) / Raw(data))),
                    label="ipv6_udp")
    capture.add(pad(bytes(base / IPv6(src=src, dst=dst) / ICMPv6EchoRequest(data=b"ping" * 8))), label="ipv6_icmp")
    capture.add(pad(bytes(base / IPv6(src=src, dst=dst) / IPv6ExtHdrHopByHop() / TCP(sport=1, dport=2) / Raw(b"x" * 16))),
                label="ipv6_hbh")
    capture.add(pad(bytes(base / IPv6(src=src, dst=dst) / IPv6ExtHdrFragment() / UDP(sport=1, dport=2) / Raw(b"x" * 16))),
                label="ipv6_frag")
    capture.add(pad(bytes(base / IPv6(src=src, dst=dst, nh=59))), label="ipv6_no_next")
    capture.add(pad(bytes(base / IPv6(src=src, dst=dst, tc=0xAB, fl=0x12345, hlim=3) / TCP(sport=7, dport=8) / Raw(b"q" * 40))),
                label="ipv6_tcp_fields")

    # IPv4 packets in the same trace are not keyed under IPv6 keys
    for size in (0, 40):
        capture.add(tcp4("10.3.0.1", "10.3.0.2", 7000 + size, 80, size), label="ipv4_tcp")
        capture.add(udp4("10.3.0.1", "10.3.0.2", 7000 + size, 53, size), label="ipv4_udp")


def case_parser_tcp_options(capture, rng):
    for words in range(0, 11):
        options = [("NOP", None)] * (4 * words)
        for size in (0, 7, 40):
            data = payload_bytes("random", size, rng)
            packet = (Ether(dst=MAC_DST, src=MAC_SRC) / IP(src="10.4.0.1", dst="10.4.0.2")
                      / TCP(sport=8000 + words, dport=80, flags="PA", options=options) / Raw(data))
            capture.add(pad(bytes(packet)), label=f"tcp_doff{5 + words}")
    packet = (Ether(dst=MAC_DST, src=MAC_SRC) / IP(src="10.4.0.1", dst="10.4.0.2")
              / TCP(sport=8100, dport=80, options=[("MSS", 1460), ("SAckOK", b""), ("Timestamp", (1, 2)), ("WScale", 7)])
              / Raw(b"hello" * 10))
    capture.add(pad(bytes(packet)), label="tcp_real_options")


def case_parser_udp(capture, rng):
    for size in (0, 1, 7, 8, 24, 31, 32, 33, 64, 512, 1472):
        kind = ["random", "zero", "alt", "text"][size % 4]
        capture.add(udp4_payload("10.5.0.1", "10.5.0.2", 9000, 9001, payload_bytes(kind, size, rng)),
                    label=f"udp_{size}")


def case_parser_udp_padded(capture, rng):
    for size in range(0, 19):
        data = bytes((0xA0 + i) & 0xFF for i in range(size))
        capture.add(udp4_payload("10.5.1.1", "10.5.1.2", 9100 + size, 53, data), label=f"udp_padded_{size}")
        capture.add(tcp4_payload("10.5.1.1", "10.5.1.2", 9200 + size, 80, data[:6]), label="tcp_padded")


def case_parser_fragment(capture, rng):
    base = Ether(dst=MAC_DST, src=MAC_SRC)
    for offset in (1, 185, 8191):
        capture.add(pad(bytes(base / IP(src="10.6.0.1", dst="10.6.0.2", frag=offset, proto=6) / Raw(payload_bytes("random", 60, rng)))),
                    label="frag_tcp_nonfirst")
        capture.add(pad(bytes(base / IP(src="10.6.0.1", dst="10.6.0.2", frag=offset, proto=17) / Raw(payload_bytes("random", 60, rng)))),
                    label="frag_udp_nonfirst")
    capture.add(pad(bytes(base / IP(src="10.6.0.1", dst="10.6.0.2", flags="MF") / TCP(sport=11, dport=22) / Raw(b"f" * 50))),
                label="frag_first_mf")
    capture.add(pad(bytes(base / IP(src="10.6.0.1", dst="10.6.0.2", flags="DF") / UDP(sport=11, dport=22) / Raw(b"d" * 50))),
                label="frag_df")
    capture.add(pad(bytes(base / IP(src="10.6.0.1", dst="10.6.0.2", flags="MF", frag=3) / UDP(sport=11, dport=22) / Raw(b"m" * 50))),
                label="frag_mf_nonfirst")


def case_parser_icmp(capture, rng):
    base = Ether(dst=MAC_DST, src=MAC_SRC)
    capture.add(pad(bytes(base / IP(src="10.7.0.1", dst="10.7.0.2") / ICMP() / Raw(b"ping" * 8))), label="icmp")
    capture.add(pad(bytes(base / IP(src="10.7.0.1", dst="10.7.0.2") / ICMP())), label="icmp_short")
    capture.add(pad(bytes(base / IP(src="10.7.0.3", dst="10.7.0.4", proto=2) / Raw(b"\x11" * 8))), label="igmp")
    capture.add(pad(bytes(base / IP(src="10.7.0.5", dst="10.7.0.6") / GRE() / Raw(b"g" * 30))), label="gre")
    capture.add(pad(bytes(base / IP(src="10.7.0.7", dst="10.7.0.8", proto=132) / Raw(b"s" * 40))), label="sctp")
    capture.add(pad(bytes(base / Dot1Q(vlan=5) / IP(src="10.7.0.1", dst="10.7.0.2") / ICMP() / Raw(b"v" * 20))),
                label="icmp_vlan")


def case_parser_non_ip(capture, rng):
    base = Ether(dst="ff:ff:ff:ff:ff:ff", src=MAC_SRC)
    capture.add(pad(bytes(base / ARP())), label="arp")
    capture.add(pad(bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=0x88CC) / Raw(b"\x02\x07" + b"l" * 40))), label="lldp")
    capture.add(pad(bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=0x8847) / Raw(b"\x00\x01\x01\x40" + bytes(40)))), label="mpls")
    capture.add(pad(bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=0x9100) / Raw(bytes(4)) / IP(src="1.1.1.1", dst="2.2.2.2") / UDP())),
                label="tpid_9100")
    capture.add(pad(bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=0x0806) / Raw(bytes(50)))), label="arp_raw")
    capture.add(bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=0x1234)), label="bare_14")
    capture.add(bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=0x1234)) + b"\x99", label="bare_15")
    capture.add(bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=0x0600) / Raw(bytes(1480))), label="long_non_ip")


def case_parser_ip_version(capture, rng):
    base = Ether(dst=MAC_DST, src=MAC_SRC)
    ipv4 = bytes(IP(src="10.8.0.1", dst="10.8.0.2") / TCP(sport=1, dport=2) / Raw(b"a" * 30))
    ipv6 = bytes(IPv6(src="2001:db8::8", dst="2001:db8::9") / TCP(sport=1, dport=2) / Raw(b"b" * 30))
    for version in (0, 5, 6, 15):
        data = bytearray(ipv4)
        data[0] = (version << 4) | (data[0] & 0x0F)
        capture.add(pad(bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=0x0800)) + bytes(data)), label=f"v4_type_version{version}")
    for version in (4, 0, 7):
        data = bytearray(ipv6)
        data[0] = (version << 4) | (data[0] & 0x0F)
        capture.add(pad(bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=0x86DD)) + bytes(data)), label=f"v6_type_version{version}")
    for ihl in (0, 1, 4):
        data = bytearray(ipv4)
        data[0] = 0x40 | ihl
        capture.add(pad(bytes(Ether(dst=MAC_DST, src=MAC_SRC, type=0x0800)) + bytes(data)), label=f"ihl{ihl}")
    for offset in (0, 1, 4):
        packet = base / IP(src="10.8.0.3", dst="10.8.0.4") / TCP(sport=3, dport=4, dataofs=offset) / Raw(b"c" * 30)
        capture.add(pad(bytes(packet)), label=f"doff{offset}")
    capture.add(pad(bytes(base / IP(src="10.8.0.5", dst="10.8.0.6") / TCP(sport=5, dport=6) / Raw(b"ok" * 10))), label="good")


def case_parser_truncated(capture, rng):
    tcp = bytes(Ether(dst=MAC_DST, src=MAC_SRC) / IP(src="10.9.0.1", dst="10.9.0.2")
                / TCP(sport=1111, dport=2222, flags="PA") / Raw(payload_bytes("random", 100, rng)))
    udp6 = bytes(Ether(dst=MAC_DST, src=MAC_SRC) / IPv6(src="2001:db8::a", dst="2001:db8::b")
                 / UDP(sport=3333, dport=4444) / Raw(payload_bytes("random", 100, rng)))
    vlan = bytes(Ether(dst=MAC_DST, src=MAC_SRC) / Dot1AD(vlan=3) / Dot1Q(vlan=4) / IP(src="10.9.0.3", dst="10.9.0.4")
                 / UDP(sport=5555, dport=6666) / Raw(payload_bytes("random", 100, rng)))
    # Cuts before, inside and after every header the parser reads
    for cut in (1, 6, 12, 13, 14, 15, 16, 17, 18, 20, 24, 30, 31, 32, 33, 34, 35, 40, 45, 50, 53, 54, 55, 60, 63, 64, 65, 86, 100):
        capture.add(tcp[:cut], label=f"tcp4_cut{cut}")
    for cut in (14, 17, 20, 30, 53, 54, 57, 61, 62, 63, 64, 70, 93, 94, 95, 96):
        capture.add(udp6[:cut], label=f"udp6_cut{cut}")
    for cut in (14, 16, 17, 18, 21, 22, 23, 30, 41, 42, 49, 50, 51, 60):
        capture.add(vlan[:cut], label=f"vlan2_cut{cut}")


def case_parser_short_window(capture, rng):
    # IP length claims more than the frame carries
    frame = tcp4_payload("10.10.0.1", "10.10.0.2", 1, 2, payload_bytes("random", 6, rng))
    capture.add(with_length(frame, 1500), label="tcp_claims_1500")
    frame = udp4_payload("10.10.0.1", "10.10.0.2", 3, 4, payload_bytes("random", 10, rng))
    capture.add(with_length(frame, 1500), label="udp_claims_1500")
    frame = udp4_payload("10.10.0.1", "10.10.0.2", 5, 6, payload_bytes("random", 30, rng))
    capture.add(with_length(frame, 9000)[:50], label="udp_claims_9000_cut50")
    packet = Ether(dst=MAC_DST, src=MAC_SRC) / IPv6(src="2001:db8::1", dst="2001:db8::2", plen=1400) / TCP(sport=7, dport=8) / Raw(b"w" * 4)
    capture.add(pad(bytes(packet)), label="ipv6_claims_1440")
    # IP length shorter than the frame
    frame = udp4_payload("10.10.0.1", "10.10.0.2", 9, 10, payload_bytes("random", 40, rng))
    capture.add(with_length(frame, 20 + 8 + 5), label="udp_len_below_frame")
    frame = tcp4_payload("10.10.0.1", "10.10.0.2", 11, 12, payload_bytes("random", 40, rng))
    capture.add(with_length(frame, 30), label="tcp_len_below_headers")


def case_parser_late_keep(capture, rng):
    long_tcp = tcp4_payload("10.11.0.1", "10.11.0.2", 100, 200, payload_bytes("random", 1446, rng))
    short_tcp = tcp4_payload("10.11.0.3", "10.11.0.4", 300, 400, payload_bytes("random", 6, rng))
    udp = udp4_payload("10.11.0.5", "10.11.0.6", 500, 600, payload_bytes("random", 120, rng))
    for beat, keep in ((20, "0x0000ffff"), (46, "0x00ff00ff"), (3, "0xfffffffe"), (5, "0x7fffffff"), (6, "0x0"),
                       (2, "0xffff0000"), (1, "0x0000ffff"), (0, "0xfffffff0")):
        capture.add(long_tcp, keep_beat=beat, keep=keep, label=f"long_keep_beat{beat}")
        capture.add(long_tcp, label="long_clean")
    for beat, keep in ((1, "0x00000005"), (1, "0x0"), (1, "0x7ffffffe"), (0, "0x0000ffff")):
        capture.add(short_tcp, keep_beat=beat, keep=keep, label=f"short_keep_beat{beat}")
    for beat in (0, 1, 2, 3, 4, 5):
        capture.add(udp, keep_beat=beat, keep="0x80000000", label=f"udp_keep_beat{beat}")


def case_parser_ipv6_jumbo_len(capture, rng):
    base = Ether(dst=MAC_DST, src=MAC_SRC)
    for plen in (65535, 65496, 65495, 65000, 1000):
        packet = base / IPv6(src="2001:db8::5", dst="2001:db8::6", plen=plen) / UDP(sport=10, dport=20, len=8 + 24) / Raw(b"j" * 24)
        capture.add(pad(bytes(packet)), label=f"ipv6_plen{plen}")
        packet = base / IPv6(src="2001:db8::5", dst="2001:db8::6", plen=plen) / TCP(sport=10, dport=20) / Raw(b"k" * 40)
        capture.add(pad(bytes(packet)), label=f"ipv6_tcp_plen{plen}")
    frame = tcp4_payload("10.12.0.1", "10.12.0.2", 1, 2, b"x" * 16)
    capture.add(with_length(frame, 65535), label="ipv4_len65535")


def case_parser_no_payload(capture, rng):
    capture.add(tcp4("10.13.0.1", "10.13.0.2", 1, 2, 0), label="tcp_empty")
    capture.add(udp4("10.13.0.1", "10.13.0.2", 3, 4, 0), label="udp_empty")
    packet = (Ether(dst=MAC_DST, src=MAC_SRC) / IP(src="10.13.0.1", dst="10.13.0.2")
              / TCP(sport=5, dport=6, options=[("NOP", None)] * 40))
    capture.add(pad(bytes(packet)), label="tcp_options_empty")
    packet = Ether(dst=MAC_DST, src=MAC_SRC) / IPv6(src="2001:db8::1", dst="2001:db8::2") / UDP(sport=7, dport=8)
    capture.add(pad(bytes(packet)), label="udp6_empty")
    packet = Ether(dst=MAC_DST, src=MAC_SRC) / Dot1Q(vlan=9) / IP(src="10.13.0.1", dst="10.13.0.2") / TCP(sport=9, dport=10)
    capture.add(pad(bytes(packet)), label="tcp_vlan_empty")


def case_parser_short_payload(capture, rng):
    for size in list(range(1, 34)) + [64, 100]:
        kind = ["random", "zero", "alt", "ones", "alt2", "nibble"][size % 6]
        data = payload_bytes(kind, size, rng)
        capture.add(tcp4_payload("10.14.0.1", "10.14.0.2", 20000 + size, 80, data), label=f"tcp_pay{size}")
        capture.add(udp4_payload("10.14.0.3", "10.14.0.4", 21000 + size, 53, data), label=f"udp_pay{size}")


def case_entropy_payloads(capture, rng):
    kinds = ("zero", "ones", "alt", "alt2", "nibble", "text", "random")
    for kind in kinds:
        for size in (8, 16, 32, 200):
            capture.add(udp4_payload("10.15.0.1", "10.15.0.2", 1, 2, payload_bytes(kind, size, rng)), label=f"ent_{kind}_{size}")
    for _ in range(40):
        period = rng.choice((1, 2, 3, 4, 5, 8))
        unit = bytes(rng.getrandbits(8) for _ in range(period))
        capture.add(udp4_payload("10.15.0.3", "10.15.0.4", 3, 4, (unit * 40)[:32]), label=f"ent_period{period}")


def case_parser_port_mode(capture, rng):
    for index in range(64):
        port = rng.randrange(4)
        src = f"10.16.0.{1 + index % 3}"
        frame = tcp4(src, "10.16.1.1", 3000 + index % 5, 80, rng.randrange(0, 80))
        capture.add(frame, port=port, label="port")


# FLOW PATTERNS
def tcp_flow(flow, size=6):
    src, dst, sport, dport = flow
    return tcp4(src, dst, sport, dport, size)


def case_one_flow(capture, rng):
    flow = ("10.20.0.1", "10.20.0.2", 40000, 443)
    for _ in range(400):
        capture.add(tcp_flow(flow, rng.choice((0, 6, 20, 100, 500))), label="flow0")


def case_four_flows_one_set(capture, rng):
    flows = kt_keys.flows_in_sets(6, [1234], 4, seed_src="10.21.0.0")
    for index in range(800):
        capture.add(tcp_flow(flows[index % 4], rng.choice((6, 20, 60))), label=f"flow{index % 4}")


def case_two_flows_alternating(capture, rng):
    flows = kt_keys.flows_in_sets(6, [77], 2, seed_src="10.22.0.0")
    for index in range(600):
        capture.add(tcp_flow(flows[index % 2], rng.choice((6, 50))), label=f"flow{index % 2}")


def random_flow_set(rng, count, prefix="10.30"):
    return [(f"{prefix}.{rng.randrange(256)}.{rng.randrange(1, 255)}", f"10.99.{rng.randrange(256)}.1",
             rng.randrange(1024, 65536), rng.choice((80, 443, 53, 22))) for _ in range(count)]


def case_random_flows(capture, rng):
    flows = random_flow_set(rng, 600)
    for _ in range(3000):
        flow = rng.choice(flows)
        if rng.random() < 0.2:
            capture.add(udp4(*flow, rng.choice((0, 8, 40))), label="udp")
        else:
            capture.add(tcp_flow(flow, rng.choice((0, 6, 30, 200))), label="tcp")


def case_random_new_flows(capture, rng):
    flows = kt_keys.flows_in_sets(6, range(300, 308), 1500, seed_src="10.40.0.0")
    for flow in flows:
        capture.add(tcp_flow(flow), label="new")


def case_new_flow_back_to_back(capture, rng):
    flows = random_flow_set(rng, 200, prefix="10.41")
    for flow in flows:
        capture.add(tcp_flow(flow), label="first")
        capture.add(tcp_flow(flow, 20), label="second")


def case_evict_race(capture, rng):
    """Four flows fill one set, then each round hits way 0's flow and a new
    flow of the set follows at once. The test runs with arrival times in one
    time unit, so every way ties on idle time and way 0 is the victim."""
    flows = kt_keys.flows_in_sets(6, [500], 64, seed_src="10.42.0.0")
    resident = list(flows[:4])
    for flow in resident:
        capture.add(tcp_flow(flow), label="fill")
    fresh = iter(flows[4:])
    for _ in range(40):
        victim = resident[0]
        capture.add(tcp_flow(victim, 30), label="hit")
        newcomer = next(fresh)
        capture.add(tcp_flow(newcomer), label="miss")
        resident[0] = newcomer


def case_flush_race(capture, rng):
    """One flow in each of sets 0 to 3, whose pairs the flush walk reaches first."""
    flows = []
    for target in range(4):
        flows += kt_keys.flows_in_sets(6, [target], 1, seed_src=f"10.44.{target}.0")
    for flow in flows:
        for _ in range(60):
            capture.add(tcp_flow(flow), label=f"set{flows.index(flow)}")


def case_alias_flows(capture, rng):
    pairs = []
    for index in range(6):
        base = kt_keys.key_bytes(0, 6, f"10.43.0.{index + 1}", "10.43.1.1", 1000 + index, 80)
        alias = kt_keys.alias_key(base, [14, 15, 16, 17, 34, 35, 36, 37])
        assert kt_keys.set_of(alias) == kt_keys.set_of(base) and kt_keys.tag_of(alias) == kt_keys.tag_of(base)
        assert alias != base
        pairs.append((kt_keys.fields_of(base), kt_keys.fields_of(alias)))
    for round_index in range(30):
        for base, alias in pairs:
            chosen = alias if (round_index + rng.randrange(2)) % 2 else base
            _, _, src, dst, sport, dport = chosen
            capture.add(tcp4(src, dst, sport, dport, rng.choice((6, 60))), label="alias")


def case_tree_traffic(capture, rng):
    flows = random_flow_set(rng, 40, prefix="10.50")
    kinds = ("zero", "alt", "random", "text", "nibble")
    for index in range(1500):
        choice = rng.random()
        flow = rng.choice(flows)
        data = payload_bytes(rng.choice(kinds), rng.choice((0, 4, 12, 32, 100, 700)), rng)
        if choice < 0.6:
            capture.add(tcp4_payload(*flow, data), port=rng.randrange(4), label="tcp")
        elif choice < 0.85:
            capture.add(udp4_payload(*flow, data), port=rng.randrange(4), label="udp")
        elif choice < 0.9:
            packet = Ether(dst=MAC_DST, src=MAC_SRC) / IP(src=flow[0], dst=flow[1]) / ICMP() / Raw(data[:64])
            capture.add(pad(bytes(packet)), port=rng.randrange(4), label="icmp")
        elif choice < 0.95:
            packet = Ether(dst=MAC_DST, src=MAC_SRC) / IPv6(src="2001:db8::1", dst="2001:db8::2") / UDP(sport=1, dport=2) / Raw(data)
            capture.add(pad(bytes(packet)), port=rng.randrange(4), label="ipv6")
        else:
            capture.add(pad(bytes(Ether(dst="ff:ff:ff:ff:ff:ff", src=MAC_SRC) / ARP())), port=rng.randrange(4), label="arp")


def case_variance_flows(capture, rng):
    """Flows of increasing length spread, for the variance code order."""
    for spread in range(16):
        flow = (f"10.60.{spread}.1", "10.60.100.1", 5000 + spread, 80)
        width = 1 << (spread % 11)
        for _ in range(24):
            size = 20 + rng.randrange(width) if width > 1 else 20
            capture.add(tcp_flow(flow, min(size, 1400)), label=f"spread{spread}")


# LINE RATE (60-byte frames, two beats)
def case_line_rate_one_flow(capture, rng):
    flow = ("10.70.0.1", "10.70.0.2", 1234, 80)
    for _ in range(3000):
        capture.add(tcp_flow(flow), label="lr")


def case_line_rate_four_flows(capture, rng):
    flows = kt_keys.flows_in_sets(6, [999], 4, seed_src="10.71.0.0")
    for index in range(3000):
        capture.add(tcp_flow(flows[index % 4]), label="lr")


def case_line_rate_random_flows(capture, rng):
    flows = random_flow_set(rng, 2000, prefix="10.72")
    for _ in range(3000):
        capture.add(tcp_flow(rng.choice(flows)), label="lr")


# ACCURACY (nanosecond timestamps carry the arrival times)
def accuracy_flow(rng, index, lengths, gaps):
    return {"flow": (f"10.80.0.{index + 1}", "10.80.1.1", 30000 + index, 443), "lengths": lengths, "gaps": gaps}


def case_accuracy(capture, rng):
    count = 4096
    flows = []
    flows.append(accuracy_flow(rng, 0, [rng.randint(64, 98) for _ in range(count)],
                               [rng.randint(300, 600) for _ in range(count)]))
    flows.append(accuracy_flow(rng, 1, [1000] + [1000 if i % 2 else 1010 for i in range(count - 1)],
                               [700] * count))
    flows.append(accuracy_flow(rng, 2, [rng.randint(64, 1500) for _ in range(count)],
                               [int(rng.expovariate(1 / 2000)) + 50 for _ in range(count)]))
    flows.append(accuracy_flow(rng, 3, [rng.choice((64, 576, 1500)) for _ in range(count)],
                               [(6, 7, 7)[i % 3] for i in range(count)]))
    flows.append(accuracy_flow(rng, 4, [rng.randint(100, 110) for _ in range(count)],
                               [400 + (1 if rng.random() < 0.3 else 0) for _ in range(count)]))
    flows.append(accuracy_flow(rng, 5, [40 + 40 * (i % 2) for i in range(count)],
                               [rng.randint(1, 60000) for _ in range(count)]))
    events = []
    for flow in flows:
        time_ns = 10_000_000
        for length, gap in zip(flow["lengths"], flow["gaps"]):
            time_ns += gap
            events.append((time_ns, flow["flow"], length))
    events.sort(key=lambda event: event[0])
    last = 0
    for time_ns, flow, length in events:
        # Frames are cut after 128 bytes, and the IP length field carries the length
        time_ns = max(time_ns, last)
        last = time_ns
        capture.add(sized_tcp4(*flow, length, cut=128), time_ns=time_ns)


CASES = {name[len("case_"):]: function for name, function in globals().items() if name.startswith("case_")}


def generate(job):
    name, out, seed = job
    rng = random.Random(f"{seed}:{name}")
    capture = Capture()
    CASES[name](capture, rng)
    capture.write(os.path.join(out, name + ".pcap"))
    return name, len(capture.frames)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    names = args.names or sorted(CASES)
    unknown = [name for name in names if name not in CASES]
    if unknown:
        sys.exit(f"unknown case: {' '.join(unknown)}")
    jobs = [(name, args.out, args.seed) for name in names]
    with multiprocessing.Pool(max(1, min(args.jobs, len(jobs)))) as pool:
        for name, count in pool.imap_unordered(generate, jobs):
            print(f"{name}: {count} frames")


if __name__ == "__main__":
    main()
