#!/usr/bin/env python3
"""Header vectors for top_hdr_vectors, packed with cocotbext-pcie's Tlp class."""
import os
import struct
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VENV = os.path.join(ROOT, "build", "venv")
PYTHON = os.path.join(VENV, "bin", "python3")
OUT = os.path.join(ROOT, "dv", "tests", "cases", "hdr_vectors.txt")
PACKAGE = "cocotbext-pcie==0.2.16"


def ensure_venv():
    # Create the virtual environment once and rerun inside it
    if os.path.realpath(sys.prefix) == os.path.realpath(VENV):
        return
    if not os.path.exists(PYTHON):
        print(f"creating {os.path.relpath(VENV, ROOT)}", flush=True)
        subprocess.check_call([sys.executable, "-m", "venv", VENV])
        subprocess.check_call([PYTHON, "-m", "pip", "install", "-q", PACKAGE])
    os.execv(PYTHON, [PYTHON, *sys.argv])


ensure_venv()

from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpAttr, TlpType  # noqa: E402
from cocotbext.pcie.core.utils import PcieId  # noqa: E402

# Enumeration used by top_hdr_vectors: port p > 0 has buses 4p-2 to 4p+1,
# a 16 MiB window at 0x8000_0000 + p * 16 MiB and a 4 GiB prefetchable window
# at 0x10_0000_0000 + p * 4 GiB. Port 0 is bus 0 device 0, its secondary bus
# is 1, and port p is device p - 1 there. Only ports 0 to 7 are used, so the
# vectors hold for both build sizes.
HOST = PcieId(0, 0, 0)


def port_id(p):
    return HOST if p == 0 else PcieId(1, p - 1, 0)


def sec_bus(p):
    return 4 * p - 2


def mem32(p, offset=0x1000):
    return 0x8000_0000 + (p << 24) + offset


def mem64(p, offset=0x2000):
    return 0x10_0000_0000 + (p << 32) + offset


def requester(p, device=1):
    return HOST if p == 0 else PcieId(sec_bus(p), device, 0)


def header_dws(tlp):
    # Pad the packed header to four DW, as the beat layout does
    raw = bytes(tlp.pack_header())
    raw += bytes(16 - len(raw))
    dws = list(struct.unpack(">4L", raw))
    check = Tlp.unpack_header(bytes(tlp.pack_header()))
    assert check.fmt_type == tlp.fmt_type, "header does not unpack to its type"
    return dws


def request(kind, src, addr=0, length=1, tag=0, attr=0, tc=0, ep=False, th=False):
    tlp = Tlp()
    tlp.fmt_type = kind
    tlp.requester_id = requester(src)
    tlp.tag = tag
    tlp.tc = tc
    tlp.attr = TlpAttr(attr)
    tlp.ep = ep
    tlp.th = th
    tlp.address = addr
    tlp.length = length
    if tlp.has_data():
        tlp.data = bytearray(4 * length)
    if kind in (TlpType.FETCH_ADD, TlpType.FETCH_ADD_64, TlpType.SWAP, TlpType.SWAP_64,
                TlpType.CAS, TlpType.CAS_64):
        tlp.first_be, tlp.last_be = 0xF, 0x0
    elif length == 1:
        tlp.first_be, tlp.last_be = 0xF, 0x0
    else:
        tlp.first_be, tlp.last_be = 0xF, 0xF
    return tlp


def config(kind, bus, device, register, tag):
    tlp = Tlp()
    tlp.fmt_type = kind
    tlp.requester_id = HOST
    tlp.completer_id = PcieId(bus, device, 0)
    tlp.address = register
    tlp.tag = tag
    tlp.length = 1
    tlp.first_be = 0xF
    if tlp.has_data():
        tlp.data = bytearray(4)
    return tlp


def completion(kind, completer, req_id, tag, length=0, byte_count=4, lower=0, attr=0, tc=0):
    tlp = Tlp()
    tlp.fmt_type = kind
    tlp.completer_id = completer
    tlp.requester_id = req_id
    tlp.tag = tag
    tlp.length = length
    tlp.byte_count = byte_count
    tlp.lower_address = lower
    tlp.attr = TlpAttr(attr)
    tlp.tc = tc
    if tlp.has_data():
        tlp.data = bytearray(4 * length)
    return tlp


def ur_for(req, completer_port):
    # Field values follow "Completions from the switch" of the registers document
    cpl = Tlp.create_ur_completion_for_tlp(req, port_id(completer_port))
    cpl.attr = TlpAttr(int(req.attr) & 0x3)
    cpl.byte_count = 4
    cpl.lower_address = 0
    return cpl


def line(src, dst, req, out):
    words = [src, dst, req.length if req.has_data() else 0]
    text = " ".join(str(w) for w in words)
    text += " " + " ".join(f"{d:08x}" for d in header_dws(req))
    text += " " + " ".join(f"{d:08x}" for d in header_dws(out))
    return text


def build():
    vectors = []
    tag = 0

    def forward(src, dst, req, converted=None):
        vectors.append(line(src, dst, req, converted or req))

    def unsupported(src, req, completer_port=None):
        port = src if completer_port is None else completer_port
        vectors.append(line(src, -1, req, ur_for(req, port)))

    # Memory requests from port 0 down to every port
    for dst in range(1, 8):
        tag += 1
        forward(0, dst, request(TlpType.MEM_READ, 0, mem32(dst), 16, tag))
        tag += 1
        forward(0, dst, request(TlpType.MEM_READ_64, 0, mem64(dst), 1024, tag, tc=dst % 8))
        forward(0, dst, request(TlpType.MEM_WRITE, 0, mem32(dst, 0x40), 8))
        forward(0, dst, request(TlpType.MEM_WRITE_64, 0, mem64(dst, 0x80), 64, attr=TlpAttr.RO))

    # Peer to peer and upstream
    for src, dst in ((2, 5), (5, 2), (1, 7), (7, 3)):
        tag += 1
        forward(src, dst, request(TlpType.MEM_READ, src, mem32(dst), 4, tag, attr=TlpAttr.IDO))
        forward(src, dst, request(TlpType.MEM_WRITE_64, src, mem64(dst), 32, ep=True))
    for src in range(1, 8):
        tag += 1
        forward(src, 0, request(TlpType.MEM_READ, src, 0x1000_0000 + 0x100 * src, 32, tag))
        forward(src, 0, request(TlpType.MEM_WRITE_64, src, 0x2_0000_0000 + 0x40 * src, 16,
                                attr=TlpAttr.NS))
    tag += 1
    forward(3, 0, request(TlpType.MEM_READ, 3, 0x1000_2000, 2, tag, th=True))

    # AtomicOps
    for kind, length in ((TlpType.FETCH_ADD, 1), (TlpType.FETCH_ADD_64, 2), (TlpType.SWAP, 2),
                         (TlpType.SWAP_64, 1), (TlpType.CAS, 2), (TlpType.CAS_64, 8)):
        tag += 1
        addr = mem64(4, 0x100) if kind.value[0] & 1 else mem32(4, 0x100)
        forward(0, 4, request(kind, 0, addr, length, tag))
        tag += 1
        forward(6, 0, request(kind, 6, 0x2_0000_1000 if kind.value[0] & 1 else 0x1000_1000,
                              length, tag))

    # Configuration requests forwarded below a downstream port
    for dst in (1, 3, 6):
        tag += 1
        req = config(TlpType.CFG_READ_1, sec_bus(dst), 0, 0x10, tag)
        out = config(TlpType.CFG_READ_0, sec_bus(dst), 0, 0x10, tag)
        forward(0, dst, req, out)
        tag += 1
        req = config(TlpType.CFG_WRITE_1, sec_bus(dst), 0, 0x04, tag)
        out = config(TlpType.CFG_WRITE_0, sec_bus(dst), 0, 0x04, tag)
        forward(0, dst, req, out)
        tag += 1
        forward(0, dst, config(TlpType.CFG_READ_1, sec_bus(dst) + 2, 5, 0x3C, tag))

    # Completions
    for src in range(1, 8):
        tag += 1
        forward(src, 0, completion(TlpType.CPL_DATA, PcieId(sec_bus(src), 0, 0), HOST, tag, 8, 32,
                                   0x20, attr=TlpAttr.RO, tc=src % 8))
        tag += 1
        forward(src, 0, completion(TlpType.CPL, PcieId(sec_bus(src), 0, 0), HOST, tag,
                                   attr=TlpAttr.IDO))
    forward(0, 3, completion(TlpType.CPL_DATA, HOST, PcieId(sec_bus(3) + 1, 4, 0), 7, 1))
    forward(5, 2, completion(TlpType.CPL_DATA, PcieId(sec_bus(5), 0, 0), PcieId(sec_bus(2), 0, 0),
                             9, 16, 64, 0x40))

    # Unsupported requests answered by the switch
    for src in (0, 3):
        tag += 1
        unsupported(src, request(TlpType.IO_READ, src, 0x1000, 1, tag))
        tag += 1
        unsupported(src, request(TlpType.IO_WRITE, src, 0x2000, 1, tag))
    tag += 1
    unsupported(0, request(TlpType.MEM_READ, 0, 0x4000_0000, 8, tag, attr=TlpAttr.RO | TlpAttr.NS,
                           tc=5))
    tag += 1
    unsupported(0, request(TlpType.MEM_READ_64, 0, 0x7_0000_0000, 1, tag, attr=TlpAttr.IDO, tc=2))
    tag += 1
    unsupported(1, request(TlpType.MEM_READ, 1, mem32(1), 4, tag))
    tag += 1
    unsupported(2, request(TlpType.MEM_READ, 2, mem32(0), 4, tag, attr=TlpAttr.RO))
    tag += 1
    unsupported(2, request(TlpType.CAS, 2, mem32(0, 0x40), 4, tag))
    tag += 1
    unsupported(3, config(TlpType.CFG_READ_0, 0, 0, 0x00, tag))
    tag += 1
    unsupported(0, config(TlpType.CFG_READ_1, sec_bus(2), 3, 0x00, tag), 0)
    tag += 1
    unsupported(0, config(TlpType.CFG_READ_1, 1, 31, 0x00, tag), 0)
    tag += 1
    unsupported(0, config(TlpType.CFG_WRITE_1, 200, 0, 0x00, tag), 0)
    return vectors


def main():
    vectors = build()
    os.makedirs(os.path.dirname(OUT), exist_ok=True)
    with open(OUT, "w") as f:
        f.write("# Generated by scripts/gen_hdr_vectors.py with cocotbext-pcie 0.2.16; do not edit.\n")
        f.write("# ingress egress(-1 = UR completion back to the ingress) payload_dw"
                " request_dw0..3 expected_dw0..3\n")
        for v in vectors:
            f.write(v + "\n")
    print(f"wrote {len(vectors)} vectors to {os.path.relpath(OUT, ROOT)}")


if __name__ == "__main__":
    main()
