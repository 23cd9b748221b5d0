#!/usr/bin/env python3
"""Write the input pcaps of the top-level tests into dv/tests/cases."""

import argparse
import pathlib
import struct

from scapy.all import Dot1AD, Dot1Q, Ether, Padding, Raw, wrpcap

MIN_LENGTH = 60
RTAG_ETYPE = 0xF1C1
PTP_ETYPE = 0x88F7
LOCAL_ETYPE = 0x88B5
GPTP_DA = "01:80:c2:00:00:0e"


def source(index):
    return "02:00:00:00:10:%02x" % index


def payload(index, length):
    body = struct.pack(">I", index)
    while len(body) < length:
        body += bytes([(len(body) * 7 + index) & 0xFF])
    return Raw(body[:length])


def rtag(seq, next_type):
    return Raw(struct.pack(">HHH", RTAG_ETYPE, 0, seq)), next_type


def ptp_message(message_type, sequence_id, correction_ns):
    # Common header of 34 bytes followed by a 10-byte timestamp
    header = struct.pack(
        ">BBHBBHq4s10sHBb",
        message_type,
        0x02,
        44,
        0,
        0,
        0x0200,
        correction_ns << 16,
        b"\x00" * 4,
        bytes.fromhex("0200000000000001") + b"\x00\x01",
        sequence_id,
        0 if message_type != 1 else 1,
        -3,
    )
    return Raw(header + b"\x00" * 10)


def tagged_frames():
    frames = []

    # C-tags of VID 100 at every priority and a priority tag
    for pcp in range(8):
        frames.append(Ether(dst="ff:ff:ff:ff:ff:ff", src=source(1), type=0x8100)
                      / Dot1Q(prio=pcp, vlan=100, type=LOCAL_ETYPE) / payload(pcp, 46 + 20 * pcp))
    frames.append(Ether(dst="ff:ff:ff:ff:ff:ff", src=source(1), type=0x8100)
                  / Dot1Q(prio=4, vlan=0, type=LOCAL_ETYPE) / payload(8, 60))

    # A single S-tag of VID 200
    frames.append(Ether(dst="ff:ff:ff:ff:ff:ff", src=source(1), type=0x88A8)
                  / Dot1AD(prio=6, vlan=200, type=LOCAL_ETYPE) / payload(9, 80))
    return frames


def double_tagged_frames():
    return [
        Ether(dst="ff:ff:ff:ff:ff:ff", src=source(2), type=0x88A8)
        / Dot1AD(prio=3, vlan=200, type=0x8100) / Dot1Q(prio=5, vlan=100, type=LOCAL_ETYPE)
        / payload(1, 100),
        Ether(dst="ff:ff:ff:ff:ff:ff", src=source(2), type=0x8100)
        / Dot1Q(prio=2, vlan=100, type=0x8100) / Dot1Q(prio=1, vlan=101, type=LOCAL_ETYPE)
        / payload(2, 100),
        Ether(dst="ff:ff:ff:ff:ff:ff", src=source(2), type=0x88A8)
        / Dot1AD(prio=7, vlan=200, type=0x88A8) / Dot1AD(prio=0, vlan=201, type=LOCAL_ETYPE)
        / payload(3, 100),
    ]


def rtag_frames():
    frames = []
    for number, seq in enumerate([0, 1, 0x7FFF, 0xFFFF]):
        tag, _ = rtag(seq, LOCAL_ETYPE)
        frames.append(Ether(dst="ff:ff:ff:ff:ff:ff", src=source(3), type=RTAG_ETYPE)
                      / Raw(bytes(tag)[2:] + struct.pack(">H", LOCAL_ETYPE)) / payload(number, 60))
    tag, _ = rtag(0x1234, LOCAL_ETYPE)
    frames.append(Ether(dst="ff:ff:ff:ff:ff:ff", src=source(3), type=0x8100)
                  / Dot1Q(prio=3, vlan=100, type=RTAG_ETYPE)
                  / Raw(bytes(tag)[2:] + struct.pack(">H", LOCAL_ETYPE)) / payload(5, 60))
    tag, _ = rtag(0x4321, LOCAL_ETYPE)
    frames.append(Ether(dst="ff:ff:ff:ff:ff:ff", src=source(3), type=0x88A8)
                  / Dot1AD(prio=2, vlan=200, type=0x8100) / Dot1Q(prio=6, vlan=100, type=RTAG_ETYPE)
                  / Raw(bytes(tag)[2:] + struct.pack(">H", LOCAL_ETYPE)) / payload(6, 60))
    return frames


def ptp_frames():
    frames = []
    layouts = [
        [],
        [Dot1Q(prio=7, vlan=100)],
        [Dot1AD(prio=7, vlan=200), Dot1Q(prio=6, vlan=100)],
    ]
    number = 0
    for message_type in (0, 1, 8):
        for layout in layouts:
            for with_rtag in (False, True):
                headers = Ether(dst=GPTP_DA, src=source(4))
                stack = headers
                for tag in layout:
                    stack = stack / tag.copy()
                message = ptp_message(message_type, number, 1000 + 37 * number)
                if with_rtag:
                    tag = Raw(struct.pack(">HHH", 0, number, PTP_ETYPE))
                    frame = stack / tag / message
                    last_type = RTAG_ETYPE
                else:
                    frame = stack / message
                    last_type = PTP_ETYPE
                _set_last_type(frame, last_type)
                frames.append(frame)
                number += 1
    return frames


def _set_last_type(frame, ether_type):
    layer = frame
    last = None
    while layer is not None and not isinstance(layer, Raw):
        last = layer
        layer = layer.payload if layer.payload else None
    last.type = ether_type


def multicast_frames():
    return [
        Ether(dst="01:00:5e:00:00:%02x" % index, src=source(5), type=LOCAL_ETYPE)
        / payload(index, 50 + 30 * index)
        for index in range(1, 4)
    ] + [
        Ether(dst="33:33:00:00:00:01", src=source(5), type=0x8100)
        / Dot1Q(prio=1, vlan=100, type=LOCAL_ETYPE) / payload(9, 64),
    ]


def broadcast_frames():
    return [
        Ether(dst="ff:ff:ff:ff:ff:ff", src=source(6), type=0x0806) / payload(1, 28),
        Ether(dst="ff:ff:ff:ff:ff:ff", src=source(6), type=LOCAL_ETYPE) / payload(2, 1486),
    ]


def link_local_frames():
    return [
        Ether(dst="01:80:c2:00:00:%02x" % last, src=source(7), type=LOCAL_ETYPE)
        / payload(last, 46)
        for last in (0x00, 0x02, 0x03, 0x0E, 0x0F, 0x10)
    ]


def triple_tagged_frames():
    return [
        Ether(dst="ff:ff:ff:ff:ff:ff", src=source(8), type=0x8100)
        / Dot1Q(vlan=1, type=0x8100) / Dot1Q(vlan=2, type=0x8100) / Dot1Q(vlan=3, type=LOCAL_ETYPE)
        / payload(1, 60),
    ]


CASES = {
    "tagged": tagged_frames,
    "double_tagged": double_tagged_frames,
    "rtag": rtag_frames,
    "ptp": ptp_frames,
    "multicast": multicast_frames,
    "broadcast": broadcast_frames,
    "link_local": link_local_frames,
    "triple_tagged": triple_tagged_frames,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"))
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Pad to the minimum length and fix the capture time, so the files are reproducible
    for name, build in CASES.items():
        frames = []
        for frame in build():
            if len(frame) < MIN_LENGTH:
                frame = frame / Padding(b"\x00" * (MIN_LENGTH - len(frame)))
            frame.time = 0
            frames.append(frame)
        path = out / (name + ".pcap")
        wrpcap(str(path), frames)
        print("gen_pcaps: %s, %d frames" % (path, len(frames)))


if __name__ == "__main__":
    main()
