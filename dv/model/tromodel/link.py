"""Sequence spaces and the start of the transaction-level link model."""

import enum

from . import defs

PSN_WIDTH = defs.value("TRO_PSN_W")
PSN_WINDOW = defs.value("TRO_PSN_WINDOW")
ACK_MAP_WIDTH = defs.value("TRO_ACK_MAP_W")
ACK_CHUNKS = PSN_WINDOW // ACK_MAP_WIDTH
BSN_WIDTH = defs.value("TRO_BSN_W")
BSN_WINDOW = defs.value("TRO_BSN_WINDOW")
BSN_AHEAD_MAX = defs.value("TRO_BSN_AHEAD_MAX")
VCS = defs.value("TRO_VCS")


class SequenceSpace:
    """Modular sequence numbers of a given width."""

    def __init__(self, width):
        self.width = width
        self.modulus = 1 << width
        self.half = self.modulus // 2

    def add(self, value, step=1):
        return (value + step) % self.modulus

    def distance(self, later, earlier):
        return (later - earlier) % self.modulus

    def is_after(self, value, reference):
        return 0 < self.distance(value, reference) < self.half

    def merge(self, current, arriving):
        """Wrap-aware maximum. An arriving value exactly half the space away is ignored."""
        return arriving if self.is_after(arriving, current) else current


PSN_SPACE = SequenceSpace(PSN_WIDTH)
BSN_SPACE = SequenceSpace(BSN_WIDTH)


class BsnClass(enum.Enum):
    IN_WINDOW = "in window"
    BEYOND_CREDIT = "beyond credit"
    OLD_DUPLICATE = "old duplicate"


def classify_bsn(bsn, head):
    """Flit store classification of d = (BSN - head) mod 1024."""
    offset = BSN_SPACE.distance(bsn, head)
    if offset < BSN_WINDOW:
        return BsnClass.IN_WINDOW
    if offset < BSN_AHEAD_MAX:
        return BsnClass.BEYOND_CREDIT
    return BsnClass.OLD_DUPLICATE


class Arrival(enum.Enum):
    STORED = "stored"
    DUPLICATE = "duplicate"
    BEYOND_CREDIT = "beyond credit"
    OLD_DUPLICATE = "old duplicate"
    OUT_OF_WINDOW = "out of window"


class PathModel:
    """One direction of one path: the sender's PSN entries and the receiver's window."""

    def __init__(self, epoch=0):
        self.epoch = epoch
        self.next_psn = 0
        self.open_entries = {}
        self.psn_low = 0
        self.ack_base = 0
        self.received = set()

    # Sender

    def can_send(self):
        return len(self.open_entries) < PSN_WINDOW

    def send(self, flit):
        if not self.can_send():
            raise RuntimeError("PSN window full")
        psn = self.next_psn
        self.open_entries[psn] = flit
        self.next_psn = PSN_SPACE.add(psn)
        return psn

    def close(self, psn):
        """Close a PSN entry (acknowledged, or replayed elsewhere) and move psn_low past closed entries."""
        self.open_entries.pop(psn, None)
        while self.psn_low != self.next_psn and self.psn_low not in self.open_entries:
            self.psn_low = PSN_SPACE.add(self.psn_low)

    # Receiver

    def receive(self, psn):
        offset = PSN_SPACE.distance(psn, self.ack_base)
        if offset >= PSN_WINDOW:
            return Arrival.OUT_OF_WINDOW
        if psn in self.received:
            return Arrival.DUPLICATE
        self.received.add(psn)
        self._advance()
        return Arrival.STORED

    def apply_psn_low(self, psn_low):
        merged = PSN_SPACE.merge(self.ack_base, psn_low)
        while self.ack_base != merged:
            self.received.discard(self.ack_base)
            self.ack_base = PSN_SPACE.add(self.ack_base)
        self._advance()

    def _advance(self):
        while self.ack_base in self.received:
            self.received.discard(self.ack_base)
            self.ack_base = PSN_SPACE.add(self.ack_base)

    def ack_map(self, chunk):
        """Received map of PSNs ack_base + 8*chunk .. ack_base + 8*chunk + 7, bit i for the i-th."""
        if not 0 <= chunk < ACK_CHUNKS:
            raise ValueError("ACK chunk out of range")
        first = PSN_SPACE.add(self.ack_base, ACK_MAP_WIDTH * chunk)
        return sum(1 << bit for bit in range(ACK_MAP_WIDTH) if PSN_SPACE.add(first, bit) in self.received)


class BundleModel:
    """BSN spaces of one bundle: the sender's numbering and the flit store's reorder windows."""

    def __init__(self):
        self.next_bsn = [0] * VCS
        self.oldest_unacked = [0] * VCS
        self.head = [0] * VCS
        self.window = [dict() for _ in range(VCS)]

    # Sender

    def can_issue(self, vc):
        return BSN_SPACE.distance(self.next_bsn[vc], self.oldest_unacked[vc]) < BSN_AHEAD_MAX

    def issue(self, vc):
        if not self.can_issue(vc):
            raise RuntimeError("BSN would run 512 or more ahead of the oldest unacknowledged flit")
        bsn = self.next_bsn[vc]
        self.next_bsn[vc] = BSN_SPACE.add(bsn)
        return bsn

    def acknowledge(self, vc, oldest_unacked):
        self.oldest_unacked[vc] = BSN_SPACE.merge(self.oldest_unacked[vc], oldest_unacked)

    # Flit store

    def arrive(self, vc, bsn, flit):
        kind = classify_bsn(bsn, self.head[vc])
        if kind is BsnClass.BEYOND_CREDIT:
            return Arrival.BEYOND_CREDIT
        if kind is BsnClass.OLD_DUPLICATE:
            return Arrival.OLD_DUPLICATE
        if bsn in self.window[vc]:
            return Arrival.DUPLICATE
        self.window[vc][bsn] = flit
        return Arrival.STORED

    def release(self, vc):
        """Flits that can leave in BSN order, oldest first."""
        released = []
        while self.head[vc] in self.window[vc]:
            released.append(self.window[vc].pop(self.head[vc]))
            self.head[vc] = BSN_SPACE.add(self.head[vc])
        return released
