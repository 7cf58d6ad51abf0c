#!/usr/bin/env python3
"""Decode every pcap of a run with tshark and check each frame.

A frame must decode as Ethernet, with HSR, PRP and PTP dissected where its EtherTypes or its
trailer say so, with no malformed finding, no error-level expert finding and a consistent HSR
LSDU size. Frames listed in the pcap's .marks file were corrupted on purpose, and their
finding is expected instead: "trunc" is a record cut short (captured length below the frame
length), "lsdu" an HSR LSDU size that does not match. A missing tshark is a failure.

The PRP trailer heuristic of tshark only runs on frames that end in a valid redundancy control
trailer, checked here from the bytes. On other frames it can only misread padding, so they are
decoded without it. Note that on short frames whose trailer sequence number is below 256,
tshark takes the leading zero byte of the trailer for Ethernet padding and raises an exception
in the PRP dissector. Such a frame is decoded again without the heuristic, must then be clean,
and is counted as not decoded as PRP.
"""

import argparse
import pathlib
import shutil
import struct
import subprocess
import sys

SEVERITY_ERROR = 0x00800000
FIELDS = [
    "frame.number",
    "frame.len",
    "frame.cap_len",
    "frame.protocols",
    "eth.type",
    "vlan.etype",
    "hsr.lsdu_size",
    "hsr.type",
    "prp.trailer.prp_size",
    "_ws.expert.severity",
    "_ws.malformed",
]


def read_marks(path):
    marks = {}
    marks_path = pathlib.Path(str(path) + ".marks")
    if marks_path.exists():
        for line in marks_path.read_text().splitlines():
            words = line.split()
            if len(words) >= 2:
                marks[int(words[0])] = words[1]
    return marks


def read_frames(path):
    data = path.read_bytes()
    if len(data) < 24:
        raise ValueError("no pcap header")
    magic = struct.unpack("<I", data[:4])[0]
    if magic not in (0xA1B2C3D4, 0xA1B23C4D):
        raise ValueError(f"pcap magic {magic:08x}")
    frames = []
    offset = 24
    while offset + 16 <= len(data):
        _, _, captured, _ = struct.unpack("<IIII", data[offset : offset + 16])
        frames.append(data[offset + 16 : offset + 16 + captured])
        offset += 16 + captured
    return frames


def has_rct(frame):
    if len(frame) < 20:
        return False
    vlan = 4 if frame[12:14] == b"\x81\x00" else 0
    suffix = struct.unpack(">H", frame[-2:])[0]
    lan_size = struct.unpack(">H", frame[-4:-2])[0]
    return (
        suffix == 0x88FB
        and (lan_size >> 12) in (0xA, 0xB)
        and (lan_size & 0xFFF) == len(frame) - 14 - vlan
    )


def numbers(text):
    values = []
    for word in text.replace(";", ",").split(","):
        word = word.strip()
        if word:
            values.append(int(word, 0))
    return values


def decode(tshark, path, heuristic):
    command = [tshark, "-n", "-r", str(path)]
    if not heuristic:
        command += ["--disable-heuristic", "prp_eth"]
    command += ["-T", "fields", "-E", "separator=/t", "-E", "occurrence=a", "-E", "aggregator=,"]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"tshark exit {result.returncode}: {result.stderr.strip()}")
    rows = {}
    for line in result.stdout.splitlines():
        row = dict(zip(FIELDS, line.split("\t")))
        rows[int(row["frame.number"])] = row
    return rows


def findings_of(row):
    protocols = row["frame.protocols"].split(":")
    findings = []
    if "eth" not in protocols:
        findings.append("not decoded as Ethernet")
    if row.get("_ws.malformed"):
        findings.append("malformed")
    severities = numbers(row.get("_ws.expert.severity", ""))
    if any(level >= SEVERITY_ERROR for level in severities):
        findings.append("error-level expert finding")

    ethertypes = numbers(row.get("eth.type", "")) + numbers(row.get("vlan.etype", ""))
    if 0x892F in ethertypes:
        if "hsr" not in protocols:
            findings.append("HSR EtherType without HSR decode")
        lsdu = numbers(row.get("hsr.lsdu_size", ""))
        vlan = 4 if "vlan" in protocols else 0
        expected = int(row["frame.len"]) - 14 - vlan
        if lsdu and lsdu[0] != expected:
            findings.append(f"lsdu {lsdu[0]} for {expected}")
    inner = numbers(row.get("hsr.type", "")) + ethertypes
    if 0x88F7 in inner and "ptp" not in protocols:
        findings.append("PTP EtherType without PTP decode")
    return findings


def check_file(tshark, path):
    try:
        frames = read_frames(path)
        with_prp = decode(tshark, path, True)
        without_prp = decode(tshark, path, False)
    except (OSError, ValueError, RuntimeError) as error:
        return 0, 0, [f"{path.name}: {error}"]

    marks = read_marks(path)
    problems = []
    not_prp = 0
    for number in sorted(without_prp):
        frame = frames[number - 1] if number <= len(frames) else b""
        row = without_prp[number]
        if has_rct(frame):
            prp_row = with_prp[number]
            prp_findings = findings_of(prp_row)
            if "prp" in prp_row["frame.protocols"].split(":") and not prp_findings:
                row = prp_row
            elif frame[-6] == 0 and "PRP" in prp_row.get("_ws.malformed", ""):
                not_prp += 1
            else:
                row = prp_row
                if "prp" not in row["frame.protocols"].split(":"):
                    problems.append(f"{path.name} frame {number}: trailer not decoded as PRP")
        findings = findings_of(row)

        short = int(row["frame.cap_len"]) < int(row["frame.len"])
        mark = marks.get(number)
        if mark == "trunc":
            if not short:
                problems.append(f"{path.name} frame {number}: marked trunc but recorded whole")
            continue
        if mark == "lsdu":
            if not any(text.startswith("lsdu") for text in findings):
                problems.append(f"{path.name} frame {number}: marked lsdu but LSDU size matches")
            continue
        if short:
            findings.append("record cut short without a mark")
        for text in findings:
            problems.append(f"{path.name} frame {number}: {text}")
    return len(without_prp), not_prp, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("paths", nargs="+", help="pcap files or folders holding them")
    args = parser.parse_args()

    tshark = shutil.which("tshark")
    if tshark is None:
        print("check_pcap: tshark not found (install the tshark package)")
        return 1

    files = []
    for name in args.paths:
        path = pathlib.Path(name)
        files += sorted(path.glob("*.pcap")) if path.is_dir() else [path]
    if not files:
        print("check_pcap: no pcap files")
        return 1

    total = 0
    short_prp = 0
    failed = 0
    for path in files:
        frames, not_prp, problems = check_file(tshark, path)
        total += frames
        short_prp += not_prp
        for text in problems:
            print(text)
        if problems:
            failed += 1
    print(
        f"check_pcap: {total} frames in {len(files)} files, {short_prp} short PRP frames "
        f"decoded without the trailer heuristic, {failed} files with findings"
    )
    print(f"{len(files) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
