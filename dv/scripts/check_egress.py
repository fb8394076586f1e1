#!/usr/bin/env python3
"""Decode every egress capture with tshark and compare it with the model's expectations.

The expectations file is written by icn_model_report(): one line per delivered copy, in the
order it left its port, with the columns port, index, frame_len, eth_dst, eth_src, vlan_id,
vlan_pcp, eth_type, inner_type, ptp_type and fcs ("-" where a field does not apply). The
captures are tx_pNN.pcap in the given folder, frames with their FCS, without those cut by
tx_er.
"""

import argparse
import shutil
import struct
import subprocess
import sys
import zlib
from pathlib import Path

FIELDS = ["frame.len", "eth.dst", "eth.src", "vlan.id", "vlan.priority", "eth.type",
          "vlan.etype", "ptp.v2.messagetype", "eth.fcs.status"]
COLUMNS = ["port", "index", "frame_len", "eth_dst", "eth_src", "vlan_id", "vlan_pcp",
           "eth_type", "inner_type", "ptp_type", "fcs"]


def read_pcap(path):
    """Frames of a classic pcap file, either byte order and time resolution."""
    data = path.read_bytes()
    if len(data) < 24:
        raise ValueError("%s: no pcap header" % path)
    magic = data[:4]
    if magic in (b"\xd4\xc3\xb2\xa1", b"\x4d\x3c\xb2\xa1"):
        order = "<"
    elif magic in (b"\xa1\xb2\xc3\xd4", b"\xa1\xb2\x3c\x4d"):
        order = ">"
    else:
        raise ValueError("%s: not a pcap file" % path)
    frames = []
    pos = 24
    while pos < len(data):
        if pos + 16 > len(data):
            raise ValueError("%s: cut record header" % path)
        caplen, origlen = struct.unpack(order + "II", data[pos + 8:pos + 16])
        if caplen != origlen or pos + 16 + caplen > len(data):
            raise ValueError("%s: cut or truncated record" % path)
        frames.append(data[pos + 16:pos + 16 + caplen])
        pos += 16 + caplen
    return frames


def decode(tshark, path):
    # PRP's trailer heuristic takes padded PTP frames for PRP and then hides the FCS status
    cmd = [tshark, "-r", str(path), "--disable-protocol", "prp", "-o", "eth.fcs:Always",
           "-o", "eth.check_fcs:TRUE",
           "-T", "fields", "-E", "separator=/t", "-E", "occurrence=f"]
    for field in FIELDS:
        cmd += ["-e", field]
    result = subprocess.run(cmd, capture_output=True, text=True, timeout=300)
    if result.returncode != 0:
        raise RuntimeError("tshark failed on %s: %s" % (path, result.stderr.strip()))
    rows = []
    for line in result.stdout.splitlines():
        values = line.split("\t")
        values += [""] * (len(FIELDS) - len(values))
        rows.append(dict(zip(FIELDS, values)))
    return rows


def number(text):
    return int(text, 0) if text not in ("", "-") else None


def check_frame(expect, row, raw):
    """Differences between one expected line, its tshark decode and its bytes."""
    problems = []
    if number(row["frame.len"]) != int(expect["frame_len"]):
        problems.append("length %s, expected %s" % (row["frame.len"], expect["frame_len"]))
    for field, column in (("eth.dst", "eth_dst"), ("eth.src", "eth_src")):
        if row[field].lower() != expect[column]:
            problems.append("%s %s, expected %s" % (field, row[field] or "missing", expect[column]))
    for field, column in (("vlan.id", "vlan_id"), ("vlan.priority", "vlan_pcp"),
                          ("eth.type", "eth_type"), ("vlan.etype", "inner_type"),
                          ("ptp.v2.messagetype", "ptp_type")):
        if number(row[field]) != number(expect[column]):
            problems.append("%s %s, expected %s" % (field, row[field] or "-", expect[column]))
    if row["eth.fcs.status"] != "1":
        problems.append("tshark reports a bad FCS")
    crc = struct.pack("<I", zlib.crc32(raw[:-4]) & 0xFFFFFFFF)
    if raw[-4:] != crc:
        problems.append("FCS %s, CRC-32 of the frame is %s" % (raw[-4:].hex(), crc.hex()))
    if raw[-4:].hex() != expect["fcs"]:
        problems.append("FCS %s, model expects %s" % (raw[-4:].hex(), expect["fcs"]))
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("expect", type=Path, help="expectations file written by the model")
    parser.add_argument("captures", type=Path, help="folder with tx_pNN.pcap")
    args = parser.parse_args()

    tshark = shutil.which("tshark")
    if not tshark:
        sys.exit("check_egress: tshark not found, the check cannot run")
    if not args.expect.is_file():
        sys.exit("check_egress: no expectations file %s" % args.expect)
    if not args.captures.is_dir():
        sys.exit("check_egress: no capture folder %s" % args.captures)

    expected = {}
    for line in args.expect.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        values = line.split("\t")
        if len(values) != len(COLUMNS):
            sys.exit("check_egress: bad expectations line: %s" % line)
        row = dict(zip(COLUMNS, values))
        expected.setdefault(int(row["port"]), []).append(row)

    captured = {int(p.stem[4:]): p for p in args.captures.glob("tx_p[0-9][0-9].pcap")}
    passed = failed = 0
    for port in sorted(set(expected) | set(captured)):
        want = expected.get(port, [])
        if port not in captured:
            print("port %d: %d frames expected, no capture file" % (port, len(want)))
            failed += len(want)
            continue
        try:
            raw = read_pcap(captured[port])
            rows = decode(tshark, captured[port])
        except (ValueError, RuntimeError, subprocess.TimeoutExpired) as err:
            print("port %d: %s" % (port, err))
            failed += max(1, len(want))
            continue
        if len(rows) != len(raw):
            print("port %d: tshark decoded %d frames of %d" % (port, len(rows), len(raw)))
            failed += 1
        if len(raw) != len(want):
            print("port %d: %d frames captured, %d expected" % (port, len(raw), len(want)))
            failed += abs(len(raw) - len(want))
        for index, (expect, row, frame) in enumerate(zip(want, rows, raw)):
            problems = check_frame(expect, row, frame)
            if problems:
                failed += 1
                print("port %d frame %d: %s" % (port, index, "; ".join(problems)))
            else:
                passed += 1

    print("check_egress: %d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
