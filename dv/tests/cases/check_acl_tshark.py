#!/usr/bin/env python3
"""Compare the model's ACL key of every frame with a key worked out from tshark's decode."""

import argparse
import glob
import ipaddress
import os
import subprocess
import sys

EXTENSIONS = {"ipv6.hopopts": 0, "ipv6.routing": 43, "ipv6.fraghdr": 44, "ipv6.dstopts": 60}
EXT_LIMIT = 56

FIELDS = ["frame.number", "frame.len", "frame.protocols", "eth.type", "vlan.etype", "vlan.id", "ieee8021ad.id",
          "ieee8021ad.svid", "ieee8021ad.cvid",
          "ip.version", "ip.hdr_len", "ip.src", "ip.dst", "ip.proto", "ip.frag_offset",
          "ipv6.version", "ipv6.src", "ipv6.dst", "ipv6.nxt",
          "ipv6.hopopts.nxt", "ipv6.hopopts.len_oct", "ipv6.routing.nxt", "ipv6.routing.len_oct",
          "ipv6.fraghdr.nxt", "ipv6.fraghdr.offset", "ipv6.dstopts.nxt", "ipv6.dstopts.len_oct",
          "tcp.srcport", "tcp.dstport", "udp.srcport", "udp.dstport"]


def model_keys(tool, path):
    out = subprocess.run([tool, path], check=True, capture_output=True, text=True).stdout
    keys = {}
    for line in out.splitlines():
        words = line.split()
        keys[int(words[0])] = dict(word.split("=", 1) for word in words[1:])
    return keys


def tshark_frames(path):
    command = ["tshark", "-n", "-r", path, "-T", "fields", "-E", "separator=\t", "-E", "occurrence=a",
               "-E", "aggregator=,", "-o", "ip.defragment:FALSE", "-o", "ipv6.defragment:FALSE",
               "-o", "ip.check_checksum:FALSE"]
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


def number(text):
    return int(text, 0)


def ports_of(record):
    for proto in ("tcp", "udp"):
        if record[f"{proto}.srcport"] and record[f"{proto}.dstport"]:
            return number(record[f"{proto}.srcport"][0]), number(record[f"{proto}.dstport"][0])
    return None


def expected_key(record):
    """The key by the ACL's rules, from the headers as tshark decoded them."""
    layers = record["frame.protocols"][0].split(":") if record["frame.protocols"] else []
    # tshark decodes two stacked 802.1ad tags as one layer with both IDs
    tags = sum(len(record[field]) for field in ("vlan.id", "ieee8021ad.id", "ieee8021ad.svid", "ieee8021ad.cvid"))
    if tags >= 3:
        return {"kind": "unparsed"}
    length = number(record["frame.len"][0])
    if length < 14 + 4 * tags + 2:
        return {"kind": "unparsed"}
    # The last EtherType, or the layer it selects where an 802.1ad tag hides it
    types = record["eth.type"] + record["vlan.etype"]
    ethertype = number(types[-1]) if types else None
    if ethertype not in (0x0800, 0x86DD):
        network = [layer for layer in layers if layer not in ("eth", "ethertype", "vlan", "ieee8021ad")][:1]
        ethertype = {"ip": 0x0800, "ipv6": 0x86DD}.get(network[0] if network else None)
    if ethertype is None:
        return {"kind": "non_ip"}
    ip = 14 + 4 * tags

    if ethertype == 0x0800:
        if length < ip + 20:
            return {"kind": "unparsed"}
        if record["ip.version"] != ["4"] or (record["ip.hdr_len"] and number(record["ip.hdr_len"][0]) < 20):
            return {"kind": "unparsed"}
        if not record["ip.src"] or not record["ip.dst"]:
            # The addresses arrived but tshark drops a header cut inside its options
            return None
        key = {"kind": "ip", "ipv6": 0, "proto": number(record["ip.proto"][0]),
               "src": ipaddress.ip_address(record["ip.src"][0]), "dst": ipaddress.ip_address(record["ip.dst"][0])}
        if number(record["ip.frag_offset"][0]) != 0:
            return dict(key, l4="absent")
        if key["proto"] not in (6, 17):
            return dict(key, l4="absent")
        ports = ports_of(record)
        return dict(key, l4="present", sport=ports[0], dport=ports[1]) if ports else dict(key, l4="unknown")

    # tshark leaves an IPv6 header with another version undecoded
    if length < ip + 40 or not record["ipv6.dst"] or record["ipv6.version"] != ["6"]:
        return {"kind": "unparsed"}
    key = {"kind": "ip", "ipv6": 1, "src": ipaddress.ip_address(record["ipv6.src"][0]),
           "dst": ipaddress.ip_address(record["ipv6.dst"][0])}
    next_header = number(record["ipv6.nxt"][0])
    seen = {name: 0 for name in EXTENSIONS}
    walked = 0
    for layer in layers[layers.index("ipv6") + 1:]:
        if layer not in EXTENSIONS:
            break
        index = seen[layer]
        seen[layer] += 1
        if walked >= EXT_LIMIT:
            return dict(key, proto=next_header, l4="unknown")
        # A header is read with the bytes the walk needs from it (Next Header
        # and Hdr Ext Len, or up to the fragment offset), and its Next Header
        # is the protocol from then on. tshark gives no field of some headers
        # cut short past those bytes, and such a frame is not compared.
        needed = 4 if layer == "ipv6.fraghdr" else 2
        if length < ip + 40 + walked + needed:
            return dict(key, proto=next_header, l4="unknown")
        length_field = "ipv6.fraghdr.offset" if layer == "ipv6.fraghdr" else layer + ".len_oct"
        if len(record[layer + ".nxt"]) <= index or len(record[length_field]) <= index:
            return None
        following = number(record[layer + ".nxt"][index])
        size = 8 if layer == "ipv6.fraghdr" else number(record[layer + ".len_oct"][index])
        if walked + size > EXT_LIMIT:
            return dict(key, proto=following, l4="unknown")
        if layer == "ipv6.fraghdr" and number(record["ipv6.fraghdr.offset"][index]) != 0:
            return dict(key, proto=following, l4="absent")
        next_header = following
        walked += size
    if next_header in EXTENSIONS.values():
        # tshark stopped inside the chain, so the walk did not end. A header
        # whose first bytes arrived inside the first 56 was read, and tshark
        # does not give its fields.
        needed = 4 if next_header == 44 else 2
        if walked < EXT_LIMIT and length >= ip + 40 + walked + needed:
            return None
        return dict(key, proto=next_header, l4="unknown")
    key["proto"] = next_header
    if next_header not in (6, 17):
        return dict(key, l4="absent")
    ports = ports_of(record)
    return dict(key, l4="present", sport=ports[0], dport=ports[1]) if ports else dict(key, l4="unknown")


def model_as_key(fields):
    if fields["kind"] != "ip":
        return {"kind": fields["kind"]}
    ipv6 = int(fields["ipv6"])
    src = int(fields["src"], 16)
    dst = int(fields["dst"], 16)
    key = {"kind": "ip", "ipv6": ipv6, "proto": int(fields["proto"]), "l4": fields["l4"],
           "src": ipaddress.IPv6Address(src) if ipv6 else ipaddress.IPv4Address(src & 0xFFFFFFFF),
           "dst": ipaddress.IPv6Address(dst) if ipv6 else ipaddress.IPv4Address(dst & 0xFFFFFFFF)}
    if not ipv6 and (src >> 32 or dst >> 32):
        key["src"] = "above 32 bits"
    if fields["l4"] == "present":
        key["sport"] = int(fields["sport"])
        key["dport"] = int(fields["dport"])
    elif fields["sport"] != "0" or fields["dport"] != "0":
        key["ports"] = "not zero"
    return key


def check(tool, path):
    keys = model_keys(tool, path)
    frames = tshark_frames(path)
    problems = []
    skipped = []
    counts = {}
    for number_, fields in sorted(keys.items()):
        record = frames.get(number_)
        if record is None:
            problems.append(f"frame {number_}: tshark did not list it")
            continue
        want = expected_key(record)
        if want is None:
            skipped.append(f"frame {number_} ({fields['label']})")
            continue
        got = model_as_key(fields)
        name = want["kind"] if want["kind"] != "ip" else want["l4"]
        counts[name] = counts.get(name, 0) + 1
        if got != want:
            problems.append(f"frame {number_} ({fields['label']}): model {got}, tshark {want}")
    return len(keys) - len(skipped), counts, problems, skipped


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--keys", required=True, help="the model's key printer")
    parser.add_argument("--pcap-dir", required=True)
    args = parser.parse_args()
    paths = sorted(glob.glob(os.path.join(args.pcap_dir, "acl_*.pcap")))
    if not paths:
        sys.exit("no ACL traces found")
    total = 0
    failures = 0
    for path in paths:
        compared, counts, problems, skipped = check(args.keys, path)
        total += compared
        summary = ", ".join(f"{name} {count}" for name, count in sorted(counts.items()))
        print(f"{os.path.basename(path)}: {compared} frames ({summary}), {len(problems)} mismatches")
        if skipped:
            print(f"  not compared, tshark decodes no field the key needs: {', '.join(skipped)}")
        for problem in problems[:10]:
            print(f"  {problem}")
        failures += len(problems)
    print(f"ACL keys against tshark: {total} frames compared, {failures} mismatches")
    if total == 0 or failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
