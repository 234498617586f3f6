#!/usr/bin/env python3
"""EVM measurement against the floating-point receiver."""

import numpy as np

import sys

from ck_model import air, channel, chest, float_rx, measure, rx

PROFILES = ("awgn", "short", "indoor", "dense")


def error_powers(config, tables, args, profile, ppm=0.0, snr=None):
    """Summed error and reference power of the fixed and float receivers over all packets."""
    totals = {"fixed": 0.0, "float": 0.0, "reference": 0.0, "failed": 0, "sets": [0] * chest.SMOOTH_SETS}
    snr = args.snr if snr is None else snr
    for index in range(args.packets):
        rng = np.random.default_rng([index, 13])
        offset = rng.uniform(-args.max_offset, args.max_offset)
        packet = air.transmit(tables, args.symbols, modulation=args.modulation, lead=700, tail=1400,
                              seed=args.seed + "/payload", packet=index)
        capture = channel.receive(packet, num_ant=args.antennas, profile=profile, snr_db=snr,
                                  offset_hz=offset, ppm=ppm, seed=args.seed + "/evm/" + profile,
                                  index=index)
        result = rx.receive(capture.samples, tables, config)
        received = result.packets[0] if result.packets else None
        if received is None or len(received.symbols) != args.symbols:
            totals["failed"] += 1
            reason = "no acquisition" if received is None else f"timing reason {received.decision.reason}"
            totals.setdefault("reasons", []).append(reason)
            measure.progress(index + 1, args.packets, f"{profile}, failed: {reason}")
            continue

        totals["sets"][received.estimate.smooth_set] += 1

        # Scale the output back to unit constellation points
        fixed = np.array([symbol.values for symbol in received.symbols])
        fixed = fixed / (config.eq.out_scale * 128 * np.sqrt(2))
        ideal = float_rx.float_receive(capture, packet, tables)
        totals["fixed"] += np.sum(np.abs(fixed - packet.data) ** 2)
        totals["float"] += np.sum(np.abs(ideal - packet.data) ** 2)
        totals["reference"] += np.sum(np.abs(packet.data) ** 2)
        measure.progress(index + 1, args.packets, f"{profile}")
    return totals


def to_db(totals, key):
    return 10 * np.log10(totals[key] / totals["reference"])


def main():
    parse = measure.parser("EVM of the fixed-point receiver against the float receiver", 200)
    parse.add_argument("--snr", type=float, default=30.0)
    parse.add_argument("--symbols", type=int, default=32)
    parse.add_argument("--modulation", default="64qam")
    parse.add_argument("--max-offset", type=float, default=0.0)
    parse.add_argument("--profiles", default=",".join(PROFILES))
    args = parse.parse_args()
    tables = air.make_tables()
    config = measure.config_from(args, num_data=args.symbols)
    print(f"evm: {args.packets} packets of {args.symbols} {args.modulation} symbols per profile, "
          f"{args.snr:g} dB, {args.antennas} antenna(s), offsets up to {args.max_offset / 1e6:g} MHz")
    print(f"settings: {measure.describe(config)}")

    computed = 0
    missed = []
    for profile in args.profiles.split(","):
        totals = error_powers(config, tables, args, profile)
        if totals["reference"] == 0:
            print(f"{profile}: every packet failed, MISSED")
            missed.append(profile)
            continue
        computed += 1
        fixed = to_db(totals, "fixed")
        ideal = to_db(totals, "float")
        gap = fixed - ideal

        # Count a packet without every symbol against the target, because it has no EVM
        if totals["failed"]:
            reasons = {reason: totals["reasons"].count(reason) for reason in sorted(set(totals["reasons"]))}
            print(f"{profile}: packets without a full set of symbols, by reason: {reasons}")
        met = gap <= measure.TARGET_EVM_GAP_DB and not totals["failed"]
        if not met:
            missed.append(profile)
        verdict = "meets target" if met else "MISSED"
        print(f"evm figure ({profile}): fixed {fixed:.2f} dB, float {ideal:.2f} dB, gap {gap:.2f} dB, "
              f"{totals['failed']} packets failed, smoothing sets {totals['sets']}, "
              f"target within {measure.TARGET_EVM_GAP_DB} dB: {verdict}",
              flush=True)
    if computed == 0:
        measure.fail("no profile gave a figure")
    if missed:
        print(f"evm: target MISSED on {', '.join(missed)}")
        sys.exit(1)
    print("evm: target met on every profile")

if __name__ == "__main__":
    main()
