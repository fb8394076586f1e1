#!/usr/bin/env python3
"""Build the stimulus pcaps of each test case from its TOML description."""

import argparse
import random
import struct
import sys
import tomllib
import zlib
from decimal import Decimal
from pathlib import Path

from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw
from scapy.utils import PcapWriter

SPUR_BYTE_NS = 800
TRUNK_BYTE_NS = 8
PREAMBLE = 8
IFG = 12

# rx line flags, as in the model header
LF_RX_ER = 0x001
LF_DRIBBLE = 0x002
LF_TIMEOUT = 0x008
LF_PRE_SHIFT = 8

PTP_TYPES = {
    "sync": 0x0,
    "delay_req": 0x1,
    "pdelay_req": 0x2,
    "pdelay_resp": 0x3,
    "follow_up": 0x8,
    "delay_resp": 0x9,
    "announce": 0xB,
}

NAMED_DA = {
    "broadcast": "ff:ff:ff:ff:ff:ff",
    "ptp_link_local": "01:80:c2:00:00:0e",
    "ptp_primary": "01:1b:19:00:00:00",
    "lldp": "01:80:c2:00:00:0e",
    "stp": "01:80:c2:00:00:00",
}

GLOBAL_REGS = {
    "SCRATCH": 0x000C, "IRQ_ENABLE": 0x0014, "JABBER_LIMIT": 0x0020, "RX_TIMEOUT": 0x0024,
    "TX_STALL": 0x0028, "TX_MAX_BYTES": 0x002C,
    "FDB_MAC_LO": 0x3000, "FDB_MAC_HI": 0x3004, "FDB_PORTS": 0x3008, "FDB_CMD": 0x300C,
    "FDB_AGE_TIME": 0x3014,
    "VLAN_VID": 0x4000, "VLAN_MEMBERS": 0x4004, "VLAN_UNTAGGED": 0x4008, "VLAN_CMD": 0x400C,
    "CELL_RESERVE": 0x5008, "DESC_RESERVE": 0x500C, "FRAME_LIMIT": 0x5010,
}
PORT_REGS = {"PORT_CTRL": 0x00, "PORT_VLAN": 0x04, "PORT_PCP_MAP": 0x08, "PORT_REENABLE": 0x10}


def byte_ns(port):
    return SPUR_BYTE_NS if port < 12 else TRUNK_BYTE_NS


def mac_bytes(text):
    return bytes(int(x, 16) for x in text.split(":"))


def with_fcs(frame):
    return frame + struct.pack("<I", zlib.crc32(frame) & 0xFFFFFFFF)


def reg_writes(entry):
    """Register writes of one [[write]] entry, a plain register or a table shortcut."""
    if "vlan" in entry:
        vid = entry["vlan"]
        members = sum(1 << p for p in entry["members"])
        untagged = sum(1 << p for p in entry.get("untagged", []))
        learn = 0x80000000 if entry.get("learn", True) else 0
        return [(GLOBAL_REGS["VLAN_VID"], vid), (GLOBAL_REGS["VLAN_MEMBERS"], members | learn),
                (GLOBAL_REGS["VLAN_UNTAGGED"], untagged), (GLOBAL_REGS["VLAN_CMD"], 2)]
    if "static" in entry:
        mac = int(entry["static"].replace(":", ""), 16)
        ports = sum(1 << p for p in entry["ports"])
        return [(GLOBAL_REGS["FDB_MAC_LO"], mac & 0xFFFFFFFF),
                (GLOBAL_REGS["FDB_MAC_HI"], (mac >> 32) | (entry.get("vid", 1) << 16)),
                (GLOBAL_REGS["FDB_PORTS"], ports), (GLOBAL_REGS["FDB_CMD"], 2)]
    if "addr" in entry:
        return [(entry["addr"], entry["value"])]
    name = entry["reg"]
    if name in PORT_REGS:
        return [(0x1000 + 0x40 * entry["port"] + PORT_REGS[name], entry["value"])]
    if name == "CLASS_LIMIT":
        return [(0x5020 + 4 * entry["cls"], entry["value"])]
    return [(GLOBAL_REGS[name], entry["value"])]


def pick_da(rng, spec, index):
    if isinstance(spec, list):
        return pick_da(rng, spec[index % len(spec)], index)
    if spec in NAMED_DA:
        return NAMED_DA[spec]
    if spec == "random_unicast":
        return "02:%02x:%02x:%02x:%02x:%02x" % tuple(rng.randrange(256) for _ in range(5))
    if spec == "random_multicast":
        return "01:00:5e:%02x:%02x:%02x" % (rng.randrange(128), rng.randrange(256),
                                            rng.randrange(256))
    return spec


def ptp_message(kind, sequence, length):
    """PTPv2 message of the given type, padded to length bytes of Ethernet payload."""
    msg_type = PTP_TYPES[kind]
    body = bytes(10) if msg_type in (0x0, 0x1, 0x8) else bytes(20)
    header = struct.pack(">BBHBBHq4s8sHHBb", msg_type, 0x02, 34 + len(body), 0, 0, 0, 0,
                         bytes(4), bytes.fromhex("0200000000000001"), 1, sequence, 0, 0)
    payload = header + body
    return payload + bytes(max(0, length - len(payload)))


def build_frame(rng, stream, index):
    """Frame bytes without FCS, and its line flags."""
    size = stream.get("size", 64)
    if isinstance(size, list):
        size = rng.randint(size[0], size[1])
    tagged = "vlan" in stream
    da = pick_da(rng, stream.get("da", "broadcast"), index)
    sa = stream.get("sa", "02:00:00:00:%02x:01" % stream["port"])
    if isinstance(sa, list):
        sa = sa[index % len(sa)]
    ptp = stream.get("ptp")

    eth_type = 0x88F7 if ptp else stream.get("ethertype", 0x0800)
    header = 18 if tagged else 14
    data_len = max(0, size - 4 - header)
    if ptp:
        kinds = ptp if isinstance(ptp, list) else [ptp]
        payload = ptp_message(kinds[index % len(kinds)], index, data_len)
    else:
        payload = bytes(rng.randrange(256) for _ in range(data_len))

    pkt = Ether(dst=da, src=sa)
    if tagged:
        vid = stream["vlan"]
        if isinstance(vid, list):
            vid = vid[index % len(vid)]
        pkt = pkt / Dot1Q(prio=stream.get("pcp", 0), id=stream.get("dei", 0), vlan=vid,
                          type=eth_type)
    else:
        pkt.type = eth_type
    pkt = pkt / Raw(load=payload)
    return bytes(pkt), 0


def apply_error(rng, frame, kind):
    """Turn a good frame (without FCS) into one with a line error; returns bytes and flags."""
    if kind == "fcs":
        good = with_fcs(frame)
        return good[:-1] + bytes([good[-1] ^ 0x5A]), 0
    if kind == "runt":
        return with_fcs(frame[:rng.randint(14, 59)]), 0
    if kind == "dribble":
        return with_fcs(frame), LF_DRIBBLE
    if kind == "rx_er":
        return with_fcs(frame), LF_RX_ER
    if kind == "oversize":
        pad = bytes(rng.randrange(256) for _ in range(rng.randint(1523, 1600) - 4 - len(frame)))
        return with_fcs(frame + pad), 0
    if kind == "jabber":
        pad = bytes(rng.randrange(256) for _ in range(2100 - 4 - len(frame)))
        return with_fcs(frame + pad), 0
    if kind == "timeout":
        return with_fcs(frame)[:rng.randint(20, len(frame))], LF_TIMEOUT
    raise ValueError("unknown error kind " + kind)


def stream_frames(rng, stream):
    """(earliest start ns, bytes, flags) for each frame of one stream."""
    count = stream.get("count", 1)
    errors = []
    for kind, n in stream.get("errors", {}).items():
        errors += [kind] * n
    positions = rng.sample(range(count), len(errors)) if errors else []
    error_at = dict(zip(positions, errors))

    t = stream.get("start_ns", 0)
    gap = stream.get("gap_ns", 0)
    port = stream["port"]
    out = []
    for i in range(count):
        frame, flags = build_frame(rng, stream, i)
        if i in error_at:
            data, flags = apply_error(rng, frame, error_at[i])
        else:
            data = with_fcs(frame)
        pre = stream.get("preamble", 7)
        if pre != 7:
            flags |= pre << LF_PRE_SHIFT
        out.append((t, data, flags))
        t += (PREAMBLE + len(data) + IFG) * byte_ns(port) + gap
    return out


def write_pcap(path, records):
    with PcapWriter(str(path), linktype=1, nano=True, sync=True) as writer:
        for t_ns, data, _ in records:
            pkt = Ether(data)
            pkt.time = Decimal(t_ns) / Decimal(1000000000)
            writer.write(pkt)


def build_case(desc_path, out_root):
    desc = tomllib.loads(desc_path.read_text())
    case = desc["case"]
    rng = random.Random(case["seed"])
    out = out_root / case["name"]
    out.mkdir(parents=True, exist_ok=True)

    with open(out / "config.tsv", "w") as cfg:
        cfg.write("# time_ns\taddr\tdata\n")
        for entry in desc.get("write", []):
            when = str(entry["at_ns"]) if "at_ns" in entry else "setup"
            for addr, value in reg_writes(entry):
                cfg.write("%s\t%04x\t%08x\n" % (when, addr, value & 0xFFFFFFFF))

    per_port = {}
    for stream in desc.get("stream", []):
        per_port.setdefault(stream["port"], []).extend(stream_frames(rng, stream))
    for port, records in sorted(per_port.items()):
        records.sort(key=lambda r: r[0])
        write_pcap(out / ("rx_p%02d.pcap" % port), records)
        with open(out / ("rx_p%02d.tsv" % port), "w") as meta:
            meta.write("# index\tline_flags\n")
            for i, (_, _, flags) in enumerate(records):
                meta.write("%d\t%x\n" % (i, flags))

    host = []
    for stream in desc.get("host", []):
        mask = sum(1 << p for p in stream["ports"])
        for t, data, _ in stream_frames(rng, dict(stream, port=14)):
            host.append((t, data[:-4], mask, stream.get("cls", 0)))
    if host:
        host.sort(key=lambda r: r[0])
        write_pcap(out / "host_tx.pcap", [(t, d, 0) for t, d, _, _ in host])
        with open(out / "host_tx.tsv", "w") as meta:
            meta.write("# index\tmask\tclass\n")
            for i, (_, _, mask, cls) in enumerate(host):
                meta.write("%d\t%x\t%d\n" % (i, mask, cls))

    with open(out / "case.tsv", "w") as info:
        info.write("name\t%s\nseed\t%d\nrun_ns\t%d\ndrain_ns\t%d\n" %
                   (case["name"], case["seed"], case["run_ns"], case.get("drain_ns", 500000)))
    return case["name"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", type=Path, help="folder that receives one folder per case")
    parser.add_argument("cases", nargs="*", help="case names (default: every *.toml here)")
    args = parser.parse_args()

    here = Path(__file__).resolve().parent
    files = sorted(here.glob("*.toml"))
    if args.cases:
        files = [here / (name + ".toml") for name in args.cases]
    for path in files:
        if not path.exists():
            sys.exit("no case description " + path.name)
        print("case", build_case(path, args.out))


if __name__ == "__main__":
    main()
