#!/usr/bin/env python3
"""Recompute per-flow length and IAT statistics from the accuracy trace with
NumPy and compare them with the statistics the block exported on flush."""

import argparse
import ipaddress
import struct
import sys

import numpy as np

import kt_keys

IAT_MAX = 0xFFFF


def read_pcap(path):
    with open(path, "rb") as handle:
        data = handle.read()
    magic = struct.unpack_from("<I", data, 0)[0]
    if magic not in (0xA1B2C3D4, 0xA1B23C4D):
        sys.exit(f"{path}: not a little-endian pcap")
    scale = 1 if magic == 0xA1B23C4D else 1000
    offset = 24
    while offset + 16 <= len(data):
        seconds, fraction, captured, _ = struct.unpack_from("<IIII", data, offset)
        offset += 16
        yield seconds * 1_000_000_000 + fraction * scale, data[offset:offset + captured]
        offset += captured


def flows_of(path):
    """Arrival times and IPv4 lengths per flow key, from untagged IPv4 TCP or UDP frames."""
    flows = {}
    for time_ns, frame in read_pcap(path):
        if len(frame) < 38 or frame[12:14] != b"\x08\x00":
            continue
        ihl = (frame[14] & 0x0F) * 4
        proto = frame[23]
        length = struct.unpack_from(">H", frame, 16)[0]
        src = str(ipaddress.ip_address(frame[26:30]))
        dst = str(ipaddress.ip_address(frame[30:34]))
        sport, dport = struct.unpack_from(">HH", frame, 14 + ihl)
        key = kt_keys.key_bytes(0, proto, src, dst, sport, dport)
        times, lengths = flows.setdefault((kt_keys.set_of(key), kt_keys.tag_of(key)), ([], []))
        times.append(time_ns)
        lengths.append(length)
    return flows


def recurrence(samples, k):
    """Mean and population variance by the block's recurrence in double precision."""
    mean = 0.0
    variance = 0.0
    for count, x in enumerate(samples):
        if count == 0:
            mean, variance = float(x), 0.0
            continue
        weight = 1.0 / (count + 1) if count < (1 << k) else 2.0 ** -k
        delta = x - mean
        mean += delta * weight
        variance += (delta * (x - mean) - variance) * weight
    return mean, variance


def within(value, reference):
    return abs(value - reference) <= max(0.005 * abs(reference), 2.0 ** -17)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pcap", required=True)
    parser.add_argument("--exports", required=True)
    args = parser.parse_args()

    flows = flows_of(args.pcap)
    records = []
    with open(args.exports) as handle:
        for line in handle:
            fields = dict(word.split("=", 1) for word in line.split())
            records.append(fields)
    if not records:
        sys.exit("no exported statistics")

    failures = 0
    print(f"{'k':>3} {'set':>5} {'statistic':>9} {'exported':>14} {'recurrence':>14} {'numpy':>14} {'error':>9}")
    for record in records:
        k = int(record["k"])
        flow = (int(record["set"]), int(record["tag"]))
        if flow not in flows:
            print(f"export for set {flow[0]} tag {flow[1]:#08x} matches no flow of the trace")
            failures += 1
            continue
        times, lengths = flows[flow]
        if int(record["count"]) != len(lengths):
            print(f"set {flow[0]}: count {record['count']}, the trace has {len(lengths)} packets")
            failures += 1
        arrivals = np.array(times, dtype=np.uint64) & np.uint64(0xFFFFFFFF)
        iats = np.minimum((np.diff(arrivals.astype(np.int64)) % (1 << 32)), IAT_MAX).astype(np.float64)
        samples = {"len": np.array(lengths, dtype=np.float64), "iat": iats}
        for name, values in samples.items():
            mean, variance = recurrence(values, k)
            exact = len(values) <= (1 << k)
            for statistic, reference, plain in ((f"{name}_mean", mean, np.mean(values)),
                                                (f"{name}_var", variance, np.var(values))):
                exported = float(record[statistic])
                ok = within(exported, reference) and (not exact or within(exported, plain))
                error = abs(exported - reference) / abs(reference) if reference else abs(exported)
                numpy_text = f"{plain:14.6f}" if exact else f"{'-':>14}"
                print(f"{k:>3} {flow[0]:>5} {statistic:>9} {exported:14.6f} {reference:14.6f} {numpy_text} "
                      f"{error:9.2e}{'' if ok else '  FAIL'}")
                failures += not ok
    print(f"NumPy check: {len(records)} exported flows, {failures} failures")
    if failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
