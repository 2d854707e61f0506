#!/usr/bin/env python3
"""Egress capture check.

Every egress frame must decode in scapy as a GTP-U G-PDU and equal, byte for
byte, an ingress frame of the same run that no earlier egress frame matched.
"""

import argparse
import collections
import sys

from scapy.all import Ether, IP, IPv6, UDP, Dot1Q
from scapy.contrib.gtp import GTP_U_Header
from scapy.utils import RawPcapReader

GTPU_PORT = 2152


def frames(path):
    return [bytes(data) for data, _ in RawPcapReader(path)]


def decode(data):
    """Return a reason string if scapy does not see a GTP-U G-PDU."""
    pkt = Ether(data)
    if not (pkt.haslayer(IP) or pkt.haslayer(IPv6)):
        return "no IP layer"
    if not pkt.haslayer(UDP) or pkt[UDP].dport != GTPU_PORT:
        return "not UDP to port 2152"
    if not pkt.haslayer(GTP_U_Header):
        return "no GTP-U header"
    gtp = pkt[GTP_U_Header]
    if gtp.version != 1 or gtp.PT != 1 or gtp.gtp_type != 255:
        return f"GTP version {gtp.version} PT {gtp.PT} type {gtp.gtp_type}"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ingress")
    parser.add_argument("egress")
    parser.add_argument("--all", action="store_true",
                        help="require every ingress frame to appear at egress")
    args = parser.parse_args()

    offered = collections.Counter(frames(args.ingress))
    sent = frames(args.egress)
    print(f"check_egress: {sum(offered.values())} ingress frames, {len(sent)} egress frames")

    errors = 0
    for index, data in enumerate(sent):
        reason = decode(data)
        if reason is not None:
            errors += 1
            if errors <= 10:
                print(f"check_egress: egress frame {index} ({len(data)} bytes): {reason}")
        if offered[data] > 0:
            offered[data] -= 1
        else:
            errors += 1
            if errors <= 10:
                print(f"check_egress: egress frame {index} ({len(data)} bytes) matches no "
                      "ingress frame")
    left = sum(offered.values())
    if args.all and left:
        errors += left
        print(f"check_egress: {left} ingress frames never left")
    print(f"check_egress: {len(sent) - min(errors, len(sent))} frames unchanged, {errors} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
