#!/usr/bin/env python3
"""Builds the feed frame corpora read by the top-level feed tests.

Each corpus is a text file of packets in the order the exchange sends them.
A packet line "p CHAN SEQ SESSION" is followed by its frames: "g LINE KIND HEX"
is the good copy for a line (0 A, 1 B, 2 recovery) and "v LINE KIND HEX" a
corrupted or claiming copy that the testbench may send in place of the good
one on that line. A line "r" marks a reset between two phases.
"""

import argparse
import os
import random
import struct
import sys

from scapy.all import IP, UDP, Dot1Q, Ether, Raw

CHANNELS = 32
SESSION_BASE = 0x5E550000
N_INST = 16384

# corruptions that the receiver must catch, with the check that catches them
RX_KINDS = {
    "mac": "MAC",
    "keep_mid": "KEEP",
    "keep_last": "KEEP",
    "trunc": "LENGTH",
    "extra": "LENGTH",
    "ip_len": "LENGTH",
    "udp_len": "LENGTH",
    "short_ip": "LENGTH",
    "oversize": "LENGTH",
    "ethertype": "PROTO",
    "ip_version": "PROTO",
    "ihl": "PROTO",
    "mf": "PROTO",
    "frag": "PROTO",
    "proto": "PROTO",
    "ip_csum": "IP_CSUM",
    "udp_csum": "UDP_CSUM",
    "udp_zero": "UDP_CSUM",
    "no_map_group": "NO_MAP",
    "no_map_port": "NO_MAP",
    "cross_line": "NO_MAP",
    "chan": "CHAN",
    "version": "HEADER",
    "count": "HEADER",
    "count_max": "HEADER",
    "msg_type": "MSG",
    "msg_len": "MSG",
    "msg_status": "MSG",
}


def csum16(data):
    if len(data) % 2:
        data = data + b"\0"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def ip_offset(frame):
    return 18 if frame[12:14] == b"\x81\x00" else 14


def ip_ok(frame):
    ip = ip_offset(frame)
    return csum16(bytes(frame[ip:ip + 20])) == 0xFFFF


def udp_ok(frame):
    ip = ip_offset(frame)
    udp_len = (frame[ip + 24] << 8) | frame[ip + 25]
    if frame[ip + 26:ip + 28] == b"\0\0":
        return False
    pseudo = bytes(frame[ip + 12:ip + 20]) + struct.pack(">HH", 17, udp_len)
    return csum16(pseudo + bytes(frame[ip + 20:ip + 20 + udp_len])) == 0xFFFF


def header(chan, count, session, seq, version=1):
    return struct.pack("<BBHIQ", version, chan, count, session, seq)


def message(rng, kind, inst, status=None):
    if status is None:
        status = rng.randrange(2) if kind in (1, 2, 3) else rng.randrange(256)
    prices = [rng.randrange(1 << 32) for _ in range(4)]
    if rng.random() < 0.6:
        bid = rng.randrange(1000, 100000)
        prices = [bid, rng.randrange(1, 5000), bid + rng.randrange(0, 50), rng.randrange(1, 5000)]
    return struct.pack("<BBHB3sIIII8s", kind, 32, inst, status, rng.randbytes(3), *prices, rng.randbytes(8))


def instrument(rng, chan):
    pick = rng.random()
    if pick < 0.70:
        return chan + CHANNELS * rng.randrange(32)
    if pick < 0.80:
        return (chan + 1 + rng.randrange(CHANNELS - 1)) % CHANNELS + CHANNELS * rng.randrange(32)
    if pick < 0.90:
        return chan + CHANNELS * rng.randrange(32, 64)
    if pick < 0.95:
        return rng.randrange(2048, N_INST)
    return rng.choice([N_INST, N_INST + chan, 0xFFFF, rng.randrange(N_INST, 1 << 16)])


def messages(rng, chan, count):
    out = []
    for _ in range(count):
        kind = rng.choices([1, 2, 3, 4], weights=[50, 15, 15, 20])[0]
        out.append(message(rng, kind, instrument(rng, chan)))
    return out


def frame(rng, line, chan, payload, tagged=False, ip_fields=None, udp_fields=None, dst_ip=None, dport=None):
    eth = Ether(dst="01:00:5e:64:%02x:%02x" % (line, chan), src="02:00:00:00:00:%02x" % line)
    fields = dict(src="10.0.%d.1" % line, dst=dst_ip or "239.100.%d.%d" % (line, chan), ttl=64, flags="DF",
                  id=rng.randrange(1 << 16))
    fields.update(ip_fields or {})
    ip = IP(**fields)
    udp = UDP(sport=40000, dport=30000 + chan if dport is None else dport, **(udp_fields or {}))
    l3 = ip / udp / Raw(payload)
    pkt = eth / Dot1Q(vlan=100 + chan, prio=rng.randrange(8)) / l3 if tagged else eth / l3
    data = bytearray(bytes(pkt))
    if len(data) < 60:
        pad = rng.randbytes(60 - len(data)) if rng.random() < 0.5 else bytes(60 - len(data))
        data += pad
    return data


class Packet:
    def __init__(self, chan, seq, session, msgs):
        self.chan = chan
        self.seq = seq
        self.session = session
        self.msgs = msgs
        self.tagged = False
        self.lines = {}
        self.variants = []

    def payload(self, msgs=None, count=None, chan=None, version=1, session=None, seq=None):
        msgs = self.msgs if msgs is None else msgs
        count = len(msgs) if count is None else count
        return header(self.chan if chan is None else chan, count, self.session if session is None else session,
                      self.seq if seq is None else seq, version) + b"".join(msgs)

    def good(self, rng, line):
        self.lines[line] = frame(rng, line, self.chan, self.payload(), self.tagged)

    def write(self, out):
        out.write("p %d %x %x\n" % (self.chan, self.seq, self.session))
        for line in sorted(self.lines):
            out.write("g %d good %s\n" % (line, self.lines[line].hex()))
        for line, kind, data in self.variants:
            out.write("v %d %s %s\n" % (line, kind, data.hex()))


def corrupt(rng, pkt, line, kind):
    """A copy of the packet with other messages, failing exactly the check of its kind."""
    chan = pkt.chan
    msgs = messages(rng, chan, rng.randrange(1, 4))
    tagged = pkt.tagged
    payload = pkt.payload(msgs)
    ip_fields = {}
    udp_fields = {}
    total = 20 + 8 + len(payload)
    if kind == "ip_len":
        delta = rng.choice([-8, -4, -2, -1, 1, 2, 4, 8])
        ip_fields["len"] = total + delta
    elif kind == "udp_len":
        udp_fields["len"] = total - 20 + rng.choice([-8, -1, 1, 2, 32])
    elif kind == "short_ip":
        ip_fields["len"] = rng.randrange(20, 28)
    elif kind == "oversize":
        msgs = messages(rng, chan, rng.choice([46, 47]))
        payload = pkt.payload(msgs)
    elif kind == "count_max":
        msgs = messages(rng, chan, 45)
        payload = pkt.payload(msgs) + rng.randbytes(16 if not tagged else 16)
    elif kind == "ip_version":
        ip_fields["version"] = rng.choice([0, 5, 6, 15])
    elif kind == "ihl":
        ip_fields["ihl"] = rng.choice([4, 6, 7, 15])
    elif kind == "mf":
        ip_fields["flags"] = "MF"
    elif kind == "frag":
        ip_fields["frag"] = rng.randrange(1, 8192)
    elif kind == "proto":
        ip_fields["proto"] = rng.choice([1, 6, 16, 18, 255])
    elif kind == "chan":
        payload = pkt.payload(msgs, chan=(chan + 1 + rng.randrange(CHANNELS - 1)) % CHANNELS)
    elif kind == "version":
        payload = pkt.payload(msgs, version=rng.choice([0, 2, 3, 255]))
    elif kind == "count":
        payload = pkt.payload(msgs, count=rng.choice([len(msgs) + 1, len(msgs) - 1, len(msgs) + 2, 0xFFFF]))
    elif kind in ("msg_type", "msg_len", "msg_status"):
        k = rng.randrange(len(msgs))
        m = bytearray(msgs[k])
        if kind == "msg_type":
            m[0] = rng.choice([0, 5, 6, 0x81, 0xFF])
        elif kind == "msg_len":
            m[1] = rng.choice([0, 31, 33, 64, 0xFF])
        else:
            m[0] = rng.choice([2, 3])
            m[4] = rng.randrange(2, 256)
        msgs[k] = bytes(m)
        payload = pkt.payload(msgs)

    dst_ip = None
    dport = None
    build_line = line
    if kind == "no_map_group":
        dst_ip = "239.%d.%d.%d" % (rng.choice([99, 101, 200]), line, chan)
    elif kind == "no_map_port":
        dport = 30000 + (chan + 1 + rng.randrange(CHANNELS - 1)) % CHANNELS
    elif kind == "cross_line":
        build_line = 1 - line

    data = frame(rng, build_line, chan, payload, tagged, ip_fields, udp_fields, dst_ip, dport)
    ip = ip_offset(data)
    if kind == "trunc":
        data = data[:rng.randrange(max(8, len(data) - 40), len(data))]
    elif kind == "extra":
        data += rng.randbytes(rng.randrange(1, 25))
    elif kind == "ethertype":
        at = 16 if tagged else 12
        data[at:at + 2] = struct.pack(">H", rng.choice([0x86DD, 0x0806, 0x88F7, 0x0801]))
    elif kind == "ip_csum":
        good = bytes(data[ip + 10:ip + 12])
        while ip_ok(data):
            data[ip + 10:ip + 12] = struct.pack(">H", struct.unpack(">H", good)[0] ^ rng.randrange(1, 1 << 16))
    elif kind == "udp_csum":
        good = struct.unpack(">H", data[ip + 26:ip + 28])[0]
        while udp_ok(data) or data[ip + 26:ip + 28] == b"\0\0":
            data[ip + 26:ip + 28] = struct.pack(">H", good ^ rng.randrange(1, 1 << 16))
    elif kind == "udp_zero":
        data[ip + 26:ip + 28] = b"\0\0"

    # the fields that the checks before this kind's read must stay right
    if RX_KINDS[kind] in ("UDP_CSUM", "NO_MAP", "CHAN", "HEADER", "MSG"):
        assert ip_ok(data), kind
    if RX_KINDS[kind] in ("NO_MAP", "CHAN", "HEADER", "MSG"):
        assert udp_ok(data), kind
    return data


class Feed:
    """Packets of the 32 channels in the exchange's send order."""

    def __init__(self, seed, first_seq=None):
        self.rng = random.Random(seed)
        self.next_seq = {}
        self.session = {}
        for c in range(CHANNELS):
            base = first_seq(c) if first_seq else (0x0123456700000000 + 0x10000 * c + self.rng.randrange(1 << 12))
            self.next_seq[c] = base
            self.session[c] = SESSION_BASE + c
        self.packets = []

    def add(self, chan, msgs, tagged_rate=0.0, recovery_rate=0.0):
        rng = self.rng
        pkt = Packet(chan, self.next_seq[chan], self.session[chan], msgs)
        self.next_seq[chan] += 1
        pkt.tagged = rng.random() < tagged_rate
        pkt.good(rng, 0)
        pkt.good(rng, 1)
        if rng.random() < recovery_rate:
            pkt.good(rng, 2)
        self.packets.append(pkt)
        return pkt

    def write(self, out):
        for pkt in self.packets:
            pkt.write(out)


def message_count(rng):
    pick = rng.random()
    if pick < 0.10:
        return 0
    if pick < 0.70:
        return rng.randrange(1, 5)
    if pick < 0.95:
        return rng.randrange(5, 21)
    return rng.randrange(21, 46)


def corpus_arb(out):
    feed = Feed(101)
    for _ in range(10200):
        feed.add(feed.rng.randrange(CHANNELS), [])
    feed.write(out)


def corpus_msgs(out):
    feed = Feed(202)
    for _ in range(2600):
        chan = feed.rng.randrange(CHANNELS)
        feed.add(chan, messages(feed.rng, chan, message_count(feed.rng)), tagged_rate=0.2, recovery_rate=0.03)
    feed.write(out)


def corpus_corrupt(out):
    feed = Feed(303)
    kinds = sorted(RX_KINDS)
    for _ in range(5000):
        rng = feed.rng
        chan = rng.randrange(CHANNELS)
        count = 0 if rng.random() < 0.2 else rng.randrange(1, 4)
        pkt = feed.add(chan, messages(rng, chan, count), tagged_rate=0.2, recovery_rate=0.02)
        # one corrupted copy per kind on about 1% of packets; the testbench sends half of them
        for kind in kinds:
            if rng.random() < 0.01:
                line = rng.randrange(2)
                pkt.variants.append((line, kind, corrupt(rng, pkt, line, kind)))
    feed.write(out)


def corpus_forged(out):
    feed = Feed(404)
    for i in range(3000):
        rng = feed.rng
        chan = rng.randrange(CHANNELS)
        pkt = feed.add(chan, messages(rng, chan, rng.choice([0, 0, 1, 2])))
        if i > 200 and rng.random() < 0.015:
            line = rng.randrange(2)
            jump = rng.choice([4096 + rng.randrange(1 << 16), 1 << 40, (1 << 62) + rng.randrange(1 << 20),
                               1 << 20])
            payload = pkt.payload(messages(rng, chan, rng.randrange(1, 3)), seq=pkt.seq + jump)
            pkt.variants.append((line, "forged", frame(rng, line, chan, payload, pkt.tagged)))
        elif i > 200 and rng.random() < 0.01:
            # just past the window when it replaces its packet on the leading line, where E is at most
            # the packet's own sequence; the testbench sends it only there
            line = rng.randrange(2)
            payload = pkt.payload(messages(rng, chan, rng.randrange(1, 3)), seq=pkt.seq + 1024 + rng.randrange(3))
            pkt.variants.append((line, "forged_edge", frame(rng, line, chan, payload, pkt.tagged)))
    feed.write(out)


def corpus_session(out):
    feed = Feed(505)
    claim = {}
    for i in range(3000):
        rng = feed.rng
        chan = rng.randrange(CHANNELS)
        pkt = feed.add(chan, messages(rng, chan, rng.choice([0, 0, 1, 2])))
        if chan not in claim and i > 200 and rng.random() < 0.01:
            # a run of packets of another session on one line
            claim[chan] = [rng.randrange(2), rng.randrange(1, 21), SESSION_BASE + 0x100 + rng.randrange(1 << 16)]
        if chan in claim:
            line, left, session = claim[chan]
            payload = pkt.payload(messages(rng, chan, rng.randrange(0, 3)), session=session)
            pkt.variants.append((line, "session", frame(rng, line, chan, payload, pkt.tagged)))
            claim[chan][1] -= 1
            if claim[chan][1] == 0:
                del claim[chan]
    feed.write(out)


def corpus_dr01(out):
    first = Feed(606)
    for _ in range(2400):
        chan = first.rng.randrange(CHANNELS)
        first.add(chan, messages(first.rng, chan, first.rng.randrange(0, 3)))
    first.write(out)
    out.write("r\n")

    # after the reset every channel restarts inside the range sent before it, so
    # sequences held at the reset come again with other messages
    sent = {c: [p.seq for p in first.packets if p.chan == c] for c in range(CHANNELS)}
    rng = random.Random(607)
    second = Feed(608, first_seq=lambda c: sent[c][0] + rng.randrange(len(sent[c]) // 4 + 1))
    for _ in range(2400):
        chan = second.rng.randrange(CHANNELS)
        second.add(chan, messages(second.rng, chan, second.rng.randrange(1, 3)))
    second.write(out)


CORPORA = {
    "arb": corpus_arb,
    "msgs": corpus_msgs,
    "corrupt": corpus_corrupt,
    "forged": corpus_forged,
    "session": corpus_session,
    "dr01": corpus_dr01,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out", help="output folder")
    parser.add_argument("names", nargs="*", help="corpora to build (all by default)")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name in args.names or sorted(CORPORA):
        path = os.path.join(args.out, name + ".txt")
        with open(path + ".tmp", "w") as out:
            out.write("# generated by dv/scripts/gen_corpus.py\n")
            CORPORA[name](out)
        os.replace(path + ".tmp", path)
    return 0


if __name__ == "__main__":
    sys.exit(main())
