#!/usr/bin/env python3
# =============================================================================
# check_tags.py : parse captured MAC frames and their delay tags with scapy
# =============================================================================
"""Usage: check_tags.py CAPTURE [CAPTURE ...]"""

import sys
import zlib

from scapy.all import BitField, ByteField, Ether, IntField, Packet, XShortField, bind_layers

FCS_BYTES = 4
TAG_OFFSET = 12
TAG_BYTES = 8
FIELDS = ("unit", "port", "channel", "fcs", "tag", "ethertype", "flags", "mask", "delay", "bytes")


# =============================================================================
# Delay tag
# =============================================================================

# The tag's own EtherType is Ether.type, and the original EtherType follows
# the delay
class DelayTag(Packet):
    name = "DelayTag"
    fields_desc = [
        BitField("marked", 0, 1),
        BitField("shaped", 0, 1),
        BitField("unused", 0, 4),
        BitField("latency_class", 0, 2),
        ByteField("reserved", 0),
        IntField("delay", 0),
        XShortField("type", 0),
    ]


bound = set()


def bind_tag(ethertype):
    if ethertype not in bound:
        bind_layers(Ether, DelayTag, type=ethertype)
        bound.add(ethertype)


def tag_flags(tag):
    return tag.marked << 7 | tag.shaped << 6 | tag.unused << 2 | tag.latency_class


# =============================================================================
# One captured line
# =============================================================================

def parse_line(text):
    fields = {}
    for item in text.split():
        key, separator, value = item.partition("=")
        if not separator or key not in FIELDS or key in fields:
            raise ValueError(f"bad field {item!r}")
        fields[key] = value
    for key in ("unit", "port", "fcs", "tag", "bytes"):
        if key not in fields:
            raise ValueError(f"no {key} field")
    if fields["fcs"] not in ("good", "bad") or fields["tag"] not in ("none", "written"):
        raise ValueError("bad fcs or tag field")
    if fields.get("channel", "0") not in ("0", "1"):
        raise ValueError("bad channel field")
    frame = bytes.fromhex(fields["bytes"])
    if len(frame) < TAG_OFFSET + TAG_BYTES + FCS_BYTES:
        raise ValueError(f"frame of {len(frame)} bytes")
    expected = None
    if fields["tag"] == "written":
        for key in ("ethertype", "flags", "mask", "delay"):
            if key not in fields:
                raise ValueError(f"no {key} field")
        low, separator, high = fields["delay"].partition("-")
        if not separator:
            raise ValueError("bad delay range")
        expected = dict(ethertype=int(fields["ethertype"], 16), flags=int(fields["flags"], 16),
                        mask=int(fields["mask"], 16), low=int(low), high=int(high))
    port = int(fields["port"])
    return int(fields["unit"]), port, int(fields.get("channel", "0")), fields["fcs"] == "good", \
        expected, frame


def check_frame(fcs_good, expected, frame):
    """Return the list of disagreements of one frame."""
    problems = []
    body = frame[:-FCS_BYTES]
    fcs = int.from_bytes(frame[-FCS_BYTES:], "little")
    if (fcs == zlib.crc32(body) & 0xFFFFFFFF) != fcs_good:
        problems.append(f"FCS {fcs:08x} is {'bad' if fcs_good else 'good'}, "
                        f"expected {'good' if fcs_good else 'bad'}")
    if expected is None:
        return problems

    bind_tag(expected["ethertype"])
    packet = Ether(body)
    if packet.type != expected["ethertype"] or not packet.haslayer(DelayTag):
        problems.append(f"EtherType {packet.type:04x}, expected {expected['ethertype']:04x}")
        return problems
    if bytes(packet) != body:
        problems.append("frame does not rebuild from its scapy dissection")
    tag = packet[DelayTag]
    flags = tag_flags(tag)
    if flags & expected["mask"] != expected["flags"] & expected["mask"]:
        problems.append(f"flags {flags:02x}, expected {expected['flags']:02x} "
                        f"under mask {expected['mask']:02x}")
    if tag.reserved != 0:
        problems.append(f"reserved byte {tag.reserved:02x}")
    if not expected["low"] <= tag.delay <= expected["high"]:
        problems.append(f"delay {tag.delay}, expected {expected['low']} to {expected['high']}")
    return problems


# =============================================================================
# Files
# =============================================================================

def check_file(path):
    """Return (frames, tags, failures) of one capture."""
    frames = tags = failures = 0
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        print(f"{path}: {error.strerror}")
        return 0, 0, 1
    for number, line in enumerate(lines, 1):
        try:
            unit, port, channel, fcs_good, expected, frame = parse_line(line)
        except ValueError as error:
            print(f"{path}:{number}: line does not parse ({error})")
            failures += 1
            continue
        frames += 1
        if expected is not None:
            tags += 1
        problems = check_frame(fcs_good, expected, frame)
        for problem in problems:
            print(f"{path}:{number}: unit {unit} port {port} channel {channel}: {problem}")
        failures += bool(problems)
    if tags == 0:
        print(f"{path}: no frame with a written tag")
        failures += 1
    return frames, tags, failures


def main(paths):
    if not paths:
        print(__doc__)
        return 2
    total_frames = total_tags = total_failures = 0
    for path in paths:
        frames, tags, failures = check_file(path)
        total_frames += frames
        total_tags += tags
        total_failures += failures
    verdict = "TAGS PASSED" if total_failures == 0 else "TAGS FAILED"
    print(f"{verdict} frames={total_frames} tags={total_tags} failures={total_failures}")
    return 0 if total_failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
