#!/usr/bin/env python3
"""Write the directed frame sets of the top-level testbench.

usage: gen_frames.py [OUTDIR]

The .pcap files and their .txt manifests next to this script are generated
by it. Each manifest line gives the receiving line (A or B), the MAC error
flag to drive with the last beat, the expected outcome and a frame name.

The frames address session slot 0 (10.1.0.1 on line A, 10.2.0.1 on line B,
UDP port 30001, session id 0x5E550001). The tests configure option 7 on
underlying 3 with 1.5 units, option 8 on underlying 5 with zero units and
slot 1 on line A as port 30002 with session id 0x5E550002, left disabled.
"""

import os
import struct
import sys

from scapy.all import IP, UDP, Dot1Q, Ether, Raw, wrpcap

IP_A = "10.1.0.1"
IP_B = "10.2.0.1"
PORT = 30001
SESSION = 0x5E550001
SRC_IP = "10.0.0.2"
SRC_PORT = 40000


def record(option, side, qty, tag=0):
    return struct.pack(">IB3xI16xI", option, side, qty, tag)


def feed(seq, records, session=SESSION, count=None):
    count = len(records) if count is None else count
    return struct.pack(">IQHH", session, seq, count, 0) + b"".join(records)


def frame(payload, dst=IP_A, port=PORT, vlan=False, ip_fields=None, udp_fields=None, inner_type=None):
    eth = Ether(dst="02:00:5e:00:01:01", src="02:00:5e:00:02:02")
    if vlan:
        eth = eth / Dot1Q(vlan=100, type=0x0800 if inner_type is None else inner_type)
    fields = {"src": SRC_IP, "dst": dst, "id": 1, "flags": "DF", "ttl": 64}
    fields.update(ip_fields or {})
    ip = IP(**fields)
    udp = UDP(sport=SRC_PORT, dport=port, **(udp_fields or {}))
    return bytes(eth / ip / udp / Raw(payload))


def ip_offset(data):
    return 18 if data[12:14] == b"\x81\x00" else 14


def udp_offset(data):
    return ip_offset(data) + 20


def patch_ip(data, offset, value):
    """Set one IPv4 header byte and recompute the header checksum."""
    b = bytearray(data)
    ip = ip_offset(b)
    b[ip + offset] = value
    b[ip + 10:ip + 12] = b"\x00\x00"
    total = sum(struct.unpack(">10H", bytes(b[ip:ip + 20])))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    b[ip + 10:ip + 12] = struct.pack(">H", ~total & 0xFFFF)
    return bytes(b)


def corrupt_udp(data):
    """Flip the last reserved record byte, which only the UDP checksum covers."""
    b = bytearray(data)
    b[-1] ^= 0x5A
    return bytes(b)


def eight(first, option=7, qty=10):
    records = [record(option, 0, qty, 0)]
    records += [record(8, r % 2, 5 + r, r) for r in range(1, 8)]
    return feed(first, records)


def smoke():
    return [("A", 0, "ok", "smoke_one_record", frame(feed(1000, [record(7, 0, 10)])))]


def rollback():
    frames = []
    good = frame(eight(1000))
    frames.append(("A", 1, "mac_err", "fcs_error", good))
    frames.append(("A", 0, "ok", "fcs_retransmit", good))

    good = frame(eight(1008))
    frames.append(("A", 0, "udp_csum", "udp_checksum", corrupt_udp(good)))
    frames.append(("A", 0, "ok", "udp_checksum_retransmit", good))

    # ends inside record 7 before its quantity, so records 0 to 6 are issued
    good = frame(eight(1016))
    frames.append(("A", 0, "len", "short_frame", good[:udp_offset(good) + 8 + 16 + 7 * 32 + 8]))
    frames.append(("A", 0, "ok", "short_frame_retransmit", good))

    good = frame(eight(1024))
    frames.append(("A", 0, "len", "long_frame", good + bytes(6)))
    frames.append(("A", 0, "ok", "long_frame_retransmit", good))
    return frames


def rx_faults():
    one = feed(900, [record(7, 0, 2)])
    frames = []

    def add(outcome, name, data, mac_error=0):
        frames.append(("A", mac_error, outcome, name, data))

    bad_type = bytearray(frame(one))
    bad_type[12:14] = b"\x86\xdd"
    add("drop_eth", "ethertype_ipv6", bytes(bad_type))
    add("drop_eth", "tag_inner_type", frame(one, vlan=True, inner_type=0x86DD))
    add("drop_ip_hdr", "ihl_6", patch_ip(frame(one), 0, 0x46))
    add("drop_ip_hdr", "more_fragments", frame(one, ip_fields={"flags": "MF"}))
    add("drop_ip_hdr", "fragment_offset", frame(one, ip_fields={"frag": 3}))
    add("drop_ip_hdr", "protocol_tcp", patch_ip(frame(one), 9, 6))
    add("drop_ip_hdr", "version_before_mac_error", patch_ip(frame(one), 0, 0x55), mac_error=1)
    add("drop_ip_csum", "ip_checksum", frame(one, ip_fields={"chksum": 0x1234}))
    add("drop_no_match", "port", frame(one, port=30999))
    add("drop_no_match", "address", frame(one, dst="10.1.0.9"))
    add("drop_no_match", "line_b_address_on_a", frame(one, dst=IP_B))
    add("drop_feed_hdr", "session_id", frame(feed(900, [record(7, 0, 2)], session=SESSION + 7)))
    add("drop_feed_hdr", "count_zero", frame(feed(900, [])))
    add("drop_feed_hdr", "count_nine", frame(feed(900, [record(7, 0, 1)] * 9)))
    add("drop_feed_hdr", "count_above_records", frame(feed(900, [record(7, 0, 1)], count=2)))
    add("drop_feed_hdr", "ip_length", patch_ip(frame(one), 3, frame(one)[ip_offset(frame(one)) + 3] + 4))
    add("drop_short", "ends_in_first_record", frame(one)[:60])
    add("drop_short", "ends_in_ip_header", frame(one)[:30])

    add("ok", "tagged", frame(feed(1000, [record(7, 0, 2)]), vlan=True))
    rejects = [record(16384, 0, 1), record(7, 2, 1), record(7, 0, 0), record(11, 0, 1)]
    add("ok", "record_rejects", frame(feed(1001, rejects)))
    add("ok", "quantity_too_big", frame(feed(1005, [record(7, 1, 524288), record(8, 1, 524287)])))
    add("ok", "no_udp_checksum", frame(feed(1007, [record(9, 1, 4)]), udp_fields={"chksum": 0}))
    add("ok", "disabled_slot", frame(feed(1008, [record(7, 0, 3)], session=SESSION + 1), port=PORT + 1))
    add("len", "tagged_long", frame(feed(1008, [record(7, 1, 2)]), vlan=True) + bytes(3))
    add("ok", "tagged_retransmit", frame(feed(1008, [record(7, 1, 2)]), vlan=True))
    return frames


def write(outdir, name, frames):
    packets = []
    for index, (_, _, _, _, data) in enumerate(frames):
        packet = Ether(data)
        assert bytes(packet) == data
        packet.time = index * 1e-6
        packets.append(packet)
    wrpcap(os.path.join(outdir, name + ".pcap"), packets, linktype=1)
    with open(os.path.join(outdir, name + ".txt"), "w", encoding="ascii") as manifest:
        manifest.write("# line mac_error outcome name\n")
        for line, mac_error, outcome, label, _ in frames:
            manifest.write(f"{line} {mac_error} {outcome} {label}\n")


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else os.path.dirname(os.path.abspath(__file__))
    write(outdir, "smoke", smoke())
    write(outdir, "rollback", rollback())
    write(outdir, "rx_faults", rx_faults())


if __name__ == "__main__":
    main()
