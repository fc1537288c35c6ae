#!/usr/bin/env python3
"""Compare the model's parsed 5-tuples with tshark's for the test traces."""

import argparse
import glob
import os
import subprocess
import sys

TRACES = ["smoke", "parser_*", "entropy_payloads", "tree_traffic", "random_flows", "alias_flows", "four_flows_one_set"]

FIELDS = ["frame.number", "ip.src", "ip.dst", "ip.proto", "ip.frag_offset", "ipv6.src", "ipv6.dst", "ipv6.nxt",
          "tcp.srcport", "tcp.dstport", "udp.srcport", "udp.dstport", "vlan.id", "ieee8021ad.id", "_ws.malformed",
          "_ws.expert.severity"]


def model_keys(harness, path, key_v6):
    command = [harness, "--parse", path] + (["--key-v6"] if key_v6 else [])
    out = subprocess.run(command, check=True, capture_output=True, text=True).stdout
    keys = {}
    for line in out.splitlines():
        words = line.split()
        fields = dict(word.split("=", 1) for word in words[1:])
        keys[int(words[0])] = fields
    return keys


def tshark_fields(path):
    command = ["tshark", "-n", "-r", path, "-T", "fields", "-E", "separator=\t", "-E", "occurrence=a",
               "-E", "aggregator=,", "-o", "ip.defragment:FALSE", "-o", "ipv6.defragment:FALSE"]
    for field in FIELDS:
        command += ["-e", field]
    out = subprocess.run(command, check=True, capture_output=True, text=True).stdout
    frames = {}
    for line in out.splitlines():
        values = line.split("\t")
        values += [""] * (len(FIELDS) - len(values))
        record = {name: value.split(",") if value else [] for name, value in zip(FIELDS, values)}
        frames[int(record["frame.number"][0])] = record
    return frames


def first(record, name):
    values = record[name]
    return values[0] if values else None


def expected_tuple(record, key_v6):
    """5-tuple of the outer header as tshark decodes it."""
    if key_v6:
        src, dst, proto = first(record, "ipv6.src"), first(record, "ipv6.dst"), first(record, "ipv6.nxt")
    else:
        src, dst, proto = first(record, "ip.src"), first(record, "ip.dst"), first(record, "ip.proto")
    if src is None:
        return None
    ports = None
    if first(record, "tcp.srcport") is not None:
        ports = (int(first(record, "tcp.srcport")), int(first(record, "tcp.dstport")))
    elif first(record, "udp.srcport") is not None:
        ports = (int(first(record, "udp.srcport")), int(first(record, "udp.dstport")))
    return src, dst, int(proto), ports


def clean(record, key_v6):
    """tshark found nothing wrong, at most two VLAN tags, not a later fragment."""
    tags = len(record["vlan.id"]) + len(record["ieee8021ad.id"])
    if record["_ws.malformed"] or record["_ws.expert.severity"] or tags > 2:
        return False
    offset = first(record, "ip.frag_offset")
    if not key_v6 and offset not in (None, "0"):
        return False
    if key_v6 and record["ip.src"]:
        return False
    return True


def check(harness, path, key_v6):
    keys = model_keys(harness, path, key_v6)
    frames = tshark_fields(path)
    compared = 0
    problems = []
    for number, key in keys.items():
        record = frames.get(number)
        if record is None:
            problems.append(f"frame {number}: tshark did not list it")
            continue
        want = expected_tuple(record, key_v6)
        keyed = key["keyed"] == "1"
        no_l4 = key["no_l4"] == "1"
        if keyed:
            compared += 1
            if want is None:
                problems.append(f"frame {number}: the model keys it, tshark found no IP header")
                continue
            src, dst, proto, ports = want
            got = (key["src"], key["dst"], int(key["proto"]))
            if got != (src, dst, proto):
                problems.append(f"frame {number}: model {got}, tshark {(src, dst, proto)}")
            if not no_l4:
                got_ports = (int(key["sport"]), int(key["dport"]))
                if ports != got_ports:
                    problems.append(f"frame {number}: model ports {got_ports}, tshark {ports}")
        elif want is not None and want[3] is not None and clean(record, key_v6):
            problems.append(f"frame {number}: tshark decodes a clean {'IPv6' if key_v6 else 'IPv4'} L4 packet "
                            f"{want}, the model does not key it")
    return compared, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness", required=True)
    parser.add_argument("--pcap-dir", required=True)
    args = parser.parse_args()

    paths = sorted({path for pattern in TRACES for path in glob.glob(os.path.join(args.pcap_dir, pattern + ".pcap"))})
    if not paths:
        sys.exit("no traces found")
    total = 0
    failures = 0
    for path in paths:
        for key_v6 in (False, True):
            compared, problems = check(args.harness, path, key_v6)
            total += compared
            name = os.path.basename(path)
            mode = "IPv6" if key_v6 else "IPv4"
            print(f"{name} ({mode} keys): {compared} keyed frames compared, {len(problems)} mismatches")
            for problem in problems[:10]:
                print(f"  {problem}")
            failures += len(problems)
    print(f"tshark cross-check: {total} keyed frames compared, {failures} mismatches")
    if total == 0 or failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
