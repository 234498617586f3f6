#!/usr/bin/env python3
"""Fine timing measurement."""

import numpy as np

from ck_model import air, channel, measure, rx


def main():
    parse = measure.parser("Share of packets whose LS1 window starts in the ISI-free prefix", 5000)
    parse.add_argument("--snr", type=float, default=10.0)
    parse.add_argument("--max-offset", type=float, default=0.0, help="carrier offset range in Hz")
    parse.add_argument("--independent-delays", action="store_true", help="draw each antenna's delays anew")
    args = parse.parse_args()
    tables = air.make_tables()
    config = measure.config_from(args, num_data=1)
    print(f"timing: {args.packets} packets, indoor profile, {args.snr:g} dB per antenna, CP 64, "
          f"{args.antennas} antenna(s), offsets up to {args.max_offset / 1e6:g} MHz")
    print(f"settings: {measure.describe(config)}")

    outcome = {"inside": 0, "early": 0, "late": 0, "missed": 0, "sync_fail": 0}
    errors = []
    for index in range(args.packets):
        rng = np.random.default_rng([index, 7])
        offset = rng.uniform(-args.max_offset, args.max_offset)
        packet = air.transmit(tables, 1, lead=700, tail=1400, seed=args.seed + "/payload", packet=index)
        capture = channel.receive(packet, num_ant=args.antennas, profile="indoor", snr_db=args.snr,
                                  offset_hz=offset, seed=args.seed + "/timing", index=index,
                                  shared_delays=not args.independent_delays)
        masked, metrics = rx.prepare(capture.samples, tables, config)
        _, result, _, _ = rx.acquire(masked, tables, config, metrics)

        # Judge the window against every antenna's clean range
        first = packet.ls1_body + min(p.first for p in capture.profiles)
        last = packet.ls1_body + max(p.first + p.spread for p in capture.profiles)
        low = last - packet.cp
        if result is None:
            outcome["missed"] += 1
        elif not result.decision.ok:
            outcome["sync_fail"] += 1
        elif result.decision.start < low:
            outcome["early"] += 1
            errors.append(result.decision.start - low)
        elif result.decision.start > first:
            outcome["late"] += 1
            errors.append(result.decision.start - first)
        else:
            outcome["inside"] += 1
        measure.progress(index + 1, args.packets, f"inside {outcome['inside']}")

    if args.packets == 0:
        measure.fail("no packets")
    share = outcome["inside"] / args.packets
    print(f"outcomes: {outcome}")
    if errors:
        print(f"distance outside the range (samples): median {np.median(np.abs(errors)):.0f}, "
              f"worst {np.max(np.abs(errors))}")
    print(f"timing figure: {100 * share:.2f}% of packets inside the ISI-free prefix, "
          f"target at least {100 * measure.TARGET_TIMING:.0f}%: {measure.verdict(share >= measure.TARGET_TIMING)}")


if __name__ == "__main__":
    main()
