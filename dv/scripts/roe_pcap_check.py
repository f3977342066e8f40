#!/usr/bin/env python3
"""Check captured RoE traffic: FCS, header fields, pad and per-flow order."""

import argparse
import struct
import sys
import zlib

from scapy.fields import BitField, ByteEnumField, ByteField, XByteField
from scapy.layers.l2 import Ether
from scapy.packet import Packet, bind_layers
from scapy.utils import RawPcapReader

SUBTYPES = {0x10: "slow_cm", 0x11: "vsd", 0x12: "ctrl_axc"}
MIN_FRAME = 60
HF_BASIC_FRAMES = 256
HFN_COUNT = 150


class RoE(Packet):
    name = "RoE"
    fields_desc = [
        BitField("ver", 0, 2),
        BitField("pkt_type", 0, 6),
        BitField("S", 0, 1),
        BitField("E", 0, 1),
        BitField("flow_id", 0, 6),
        BitField("T", 0, 1),
        BitField("seq_ts", 0, 31),
        ByteField("hfn", 0),
        ByteField("x_seg", 0),
        BitField("abort", 0, 1),
        BitField("last_bits", 0, 3),
        BitField("reserved", 0, 6),
        BitField("pad", 0, 6),
    ]

    def guess_payload_class(self, payload):
        return RoEControl if self.pkt_type == 0 else Packet.guess_payload_class(self, payload)


class RoEControl(Packet):
    name = "RoE control"
    fields_desc = [ByteEnumField("subtype", 0x10, SUBTYPES)]


HEADER_BYTES = 14 + len(RoE())


class Flow:
    def __init__(self, key):
        self.key = key
        self.packets = 0
        self.last_seq = None
        self.last_pos = None
        self.step = None
        self.payload = None
        self.in_frame = False


class Checker:
    def __init__(self, etype, allow_gaps):
        self.etype = etype
        self.allow_gaps = allow_gaps
        self.errors = 0
        self.frames = 0
        self.fast_cm = 0
        self.flows = {}
        self.kinds = {}

    def error(self, where, text):
        self.errors += 1
        if self.errors <= 30:
            print(f"ERROR {where}: {text}")

    def frame(self, where, data):
        self.frames += 1
        if len(data) < MIN_FRAME + 4:
            self.error(where, f"frame of {len(data)} bytes")
            return
        body, fcs = data[:-4], struct.unpack("<I", data[-4:])[0]
        if zlib.crc32(body) != fcs:
            self.error(where, f"FCS {fcs:08x}, expected {zlib.crc32(body):08x}")
            return
        eth = Ether(body)
        if eth.type != self.etype:
            self.fast_cm += 1
            return
        self.roe(where, eth, body)

    def roe(self, where, eth, body):
        if len(body) < HEADER_BYTES:
            self.error(where, "RoE frame shorter than its header")
            return
        roe = RoE(body[14:HEADER_BYTES])
        if roe.ver != 0:
            self.error(where, f"ver {roe.ver}")
        control = roe.pkt_type == 0
        first = HEADER_BYTES + (1 if control else 0)
        kind = "axc"
        if control:
            subtype = body[HEADER_BYTES]
            if subtype not in SUBTYPES:
                self.error(where, f"control subtype 0x{subtype:02x}")
                return
            kind = SUBTYPES[subtype]
        self.kinds[kind] = self.kinds.get(kind, 0) + 1

        # Pad and payload length
        payload_len = len(body) - first - roe.pad
        if payload_len <= 0:
            self.error(where, f"pad {roe.pad} leaves no payload in {len(body)} bytes")
            return
        if roe.pad and len(body) != MIN_FRAME:
            self.error(where, f"pad {roe.pad} in a frame of {len(body)} bytes")
        if any(body[first + payload_len:]):
            self.error(where, "nonzero pad bytes")
        if roe.reserved:
            self.error(where, "reserved extended header bits set")
        if kind != "slow_cm" and (roe.abort or roe.last_bits):
            self.error(where, "abort or last_bits outside slow C&M")

        key = (eth.src, eth.dst, roe.flow_id, kind)
        flow = self.flows.setdefault(key, Flow(key))
        flow.packets += 1
        self.sequence(where, flow, roe)
        if kind == "axc":
            self.axc(where, flow, roe, payload_len)
        elif kind == "slow_cm":
            self.slow_cm(where, flow, roe, payload_len)
        elif roe.S and roe.x_seg != 0:
            self.error(where, f"S set on segment {roe.x_seg}")

    def sequence(self, where, flow, roe):
        if roe.T:
            return
        if flow.last_seq is not None:
            expected = (flow.last_seq + 1) % (1 << 31)
            if roe.seq_ts != expected and not self.allow_gaps:
                self.error(where, f"flow {flow.key[2]} sequence {roe.seq_ts}, expected {expected}")
        flow.last_seq = roe.seq_ts

    def axc(self, where, flow, roe, payload_len):
        if roe.hfn >= HFN_COUNT:
            self.error(where, f"HFN {roe.hfn}")
            return
        if flow.payload is not None and payload_len != flow.payload:
            self.error(where, f"AxC payload {payload_len} bytes, earlier {flow.payload}")
        flow.payload = payload_len

        # N_bf is taken from the spacing of consecutive packets
        pos = roe.hfn * HF_BASIC_FRAMES + roe.x_seg
        if flow.last_pos is not None:
            step = (pos - flow.last_pos) % (HFN_COUNT * HF_BASIC_FRAMES)
            if step == 0:
                self.error(where, f"flow {flow.key[2]} repeats HFN {roe.hfn} X {roe.x_seg}")
            elif flow.step is None:
                flow.step = step
            elif step != flow.step and not self.allow_gaps:
                self.error(where, f"flow {flow.key[2]} moved {step} basic frames, earlier {flow.step}")
        flow.last_pos = pos
        if flow.step:
            contains_start = roe.x_seg == 0 or roe.x_seg + flow.step > HF_BASIC_FRAMES
            if roe.S != contains_start:
                self.error(where, f"S={roe.S} at X {roe.x_seg} with N_bf {flow.step}")
        if roe.T and roe.seq_ts % (HFN_COUNT * HF_BASIC_FRAMES) != pos:
            self.error(where, f"timestamp {roe.seq_ts} disagrees with HFN {roe.hfn} X {roe.x_seg}")

    def slow_cm(self, where, flow, roe, payload_len):
        if roe.T:
            self.error(where, "slow C&M with T=1")
        if roe.hfn or roe.x_seg & 0xFE:
            self.error(where, "slow C&M with HFN or segment set")
        if (roe.x_seg & 1) != (not flow.in_frame):
            self.error(where, f"slow C&M F={roe.x_seg & 1} after a segment with E={int(not flow.in_frame)}")
        if not roe.E and (roe.abort or roe.last_bits):
            self.error(where, "abort or last_bits without E")
        if not roe.E:
            if flow.payload is not None and flow.in_frame and payload_len != flow.payload:
                self.error(where, f"slow C&M segment of {payload_len} bytes, earlier {flow.payload}")
            flow.payload = payload_len
        flow.in_frame = not roe.E

    def summary(self):
        print(f"{self.frames} frames, {self.fast_cm} fast C&M, "
              + ", ".join(f"{n} {k}" for k, n in sorted(self.kinds.items())))
        for flow in self.flows.values():
            src, dst, flow_id, kind = flow.key
            print(f"  {src} -> {dst} flow_id {flow_id:2d} {kind:8s} {flow.packets} packets")
        print(f"roe_pcap_check: {self.errors} errors")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--etype", type=lambda text: int(text, 0), default=0xAEFE)
    parser.add_argument("--allow-gaps", action="store_true")
    parser.add_argument("pcaps", nargs="+")
    opts = parser.parse_args()

    bind_layers(Ether, RoE, type=opts.etype)
    checker = Checker(opts.etype, opts.allow_gaps)

    # Merge the ports in capture order, because a flow moves on failover
    records = []
    for path in opts.pcaps:
        for index, (data, meta) in enumerate(RawPcapReader(path)):
            stamp = (meta.sec, meta.usec)
            records.append((stamp, path, index, bytes(data)))
    records.sort(key=lambda record: (record[0], record[1], record[2]))
    for _, path, index, data in records:
        checker.frame(f"{path.rsplit('/', 1)[-1]}#{index}", data)

    checker.summary()
    return 1 if checker.errors or not checker.frames else 0


if __name__ == "__main__":
    sys.exit(main())
