"""Sequence spaces, BSN classification and the path and bundle models."""

import pytest

from tromodel import link
from tromodel.link import Arrival, BsnClass, BundleModel, PathModel

VC_REQUEST = 0


def test_modular_comparison_and_merge():
    space = link.PSN_SPACE
    assert space.is_after(0, 127) and not space.is_after(127, 0)
    assert space.distance(2, 126) == 4
    assert space.merge(126, 3) == 3
    assert space.merge(3, 126) == 3
    assert space.merge(0, 64) == 0
    assert link.BSN_SPACE.merge(1020, 5) == 5


@pytest.mark.parametrize("offset, expected", [
    (0, BsnClass.IN_WINDOW), (255, BsnClass.IN_WINDOW),
    (256, BsnClass.BEYOND_CREDIT), (511, BsnClass.BEYOND_CREDIT),
    (512, BsnClass.OLD_DUPLICATE), (1023, BsnClass.OLD_DUPLICATE),
])
def test_bsn_classification_bounds(offset, expected):
    for head in (0, 700, 1023):
        assert link.classify_bsn((head + offset) % 1024, head) is expected


def test_late_replay_after_head_moved_is_an_old_duplicate():
    # BSN 500 delivered, head at 530, ACK lost and the flit replayed
    assert link.classify_bsn(500, 530) is BsnClass.OLD_DUPLICATE


def test_bundle_releases_in_order_across_the_wrap():
    bundle = BundleModel()
    bundle.head[VC_REQUEST] = 1022
    assert bundle.arrive(VC_REQUEST, 1, "c") is Arrival.STORED
    assert bundle.arrive(VC_REQUEST, 1023, "b") is Arrival.STORED
    assert bundle.release(VC_REQUEST) == []
    assert bundle.arrive(VC_REQUEST, 0, "x") is Arrival.STORED
    assert bundle.arrive(VC_REQUEST, 1022, "a") is Arrival.STORED
    assert bundle.arrive(VC_REQUEST, 1023, "again") is Arrival.DUPLICATE
    assert bundle.release(VC_REQUEST) == ["a", "b", "x", "c"]
    assert bundle.head[VC_REQUEST] == 2
    assert bundle.arrive(VC_REQUEST, 1023, "late") is Arrival.OLD_DUPLICATE
    assert bundle.arrive(VC_REQUEST, 2 + 256, "early") is Arrival.BEYOND_CREDIT


def test_sender_stays_under_512_ahead():
    bundle = BundleModel()
    issued = [bundle.issue(VC_REQUEST) for _ in range(512)]
    assert issued[-1] == 511
    assert not bundle.can_issue(VC_REQUEST)
    bundle.acknowledge(VC_REQUEST, 1)
    assert bundle.issue(VC_REQUEST) == 512


def test_path_window_and_ack_map_across_the_wrap():
    path = PathModel()
    path.ack_base = 125
    for psn in (125, 126, 1, 3):
        assert path.receive(psn) is Arrival.STORED
    assert path.ack_base == 127
    assert path.ack_map(0) == 0b10100
    assert path.receive(1) is Arrival.DUPLICATE
    assert path.receive(127 + 64) is Arrival.OUT_OF_WINDOW
    assert path.receive(124) is Arrival.OUT_OF_WINDOW


def test_psn_low_moves_the_receiver_past_a_replayed_flit():
    sender, receiver = PathModel(), PathModel()
    first, second, third = (sender.send(name) for name in ("f0", "f1", "f2"))
    receiver.receive(second)
    receiver.receive(third)
    assert receiver.ack_base == first
    # The first flit went out again elsewhere and its entry was closed
    sender.close(first)
    assert sender.psn_low == second
    receiver.apply_psn_low(sender.psn_low)
    assert receiver.ack_base == 3


def test_path_window_is_64_entries():
    path = PathModel()
    for _ in range(64):
        path.send(None)
    assert not path.can_send()
    with pytest.raises(RuntimeError):
        path.send(None)


def test_replay_straddles_the_wrap_in_both_spaces():
    # Path 0 sends PSNs 126, 127, 0 carrying BSNs 1022, 1023, 0. The flit with
    # PSN 127 and BSN 1023 is lost and goes out again on path 1.
    path_tx = [PathModel(), PathModel()]
    path_rx = [PathModel(), PathModel()]
    path_tx[0].next_psn = path_tx[0].psn_low = path_rx[0].ack_base = 126
    sender, receiver = BundleModel(), BundleModel()
    sender.next_bsn[VC_REQUEST] = sender.oldest_unacked[VC_REQUEST] = receiver.head[VC_REQUEST] = 1022

    sent = []
    for _ in range(3):
        bsn = sender.issue(VC_REQUEST)
        sent.append((path_tx[0].send(bsn), bsn))
    assert sent == [(126, 1022), (127, 1023), (0, 0)]

    delivered = []
    for psn, bsn in (sent[0], sent[2]):
        assert path_rx[0].receive(psn) is Arrival.STORED
        assert receiver.arrive(VC_REQUEST, bsn, bsn) is Arrival.STORED
        delivered += receiver.release(VC_REQUEST)
    assert delivered == [1022]
    assert path_rx[0].ack_base == 127

    replay_psn = path_tx[1].send(1023)
    path_tx[0].close(127)
    assert path_rx[1].receive(replay_psn) is Arrival.STORED
    assert receiver.arrive(VC_REQUEST, 1023, 1023) is Arrival.STORED
    delivered += receiver.release(VC_REQUEST)
    assert delivered == [1022, 1023, 0]

    # The original path's receiver moves past the replayed PSN once psn_low arrives
    path_tx[0].close(126)
    path_tx[0].close(0)
    path_rx[0].apply_psn_low(path_tx[0].psn_low)
    assert path_tx[0].psn_low == 1 and path_rx[0].ack_base == 1

    # A late copy of the lost flit is an old duplicate
    assert receiver.arrive(VC_REQUEST, 1023, 1023) is Arrival.OLD_DUPLICATE
