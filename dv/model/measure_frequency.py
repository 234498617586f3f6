#!/usr/bin/env python3
"""Residual carrier offset measurement."""

import numpy as np

from ck_model import air, channel, measure, rx
from ck_model.fixed import wrap

SUBCARRIER_SHARE = 0.02


def increment_hz(increment):
    """Frequency that a signed 32-bit phase step removes, as the derotator applies it."""
    return -int(wrap(increment, 32)) / 2 ** 32 * air.SAMPLE_RATE


def main():
    parse = measure.parser("Residual carrier offset after the coarse and long-pair estimates", 1000)
    parse.add_argument("--snr", type=float, default=10.0)
    parse.add_argument("--max-offset", type=float, default=8e6)
    parse.add_argument("--profile", default="awgn")
    args = parse.parse_args()
    tables = air.make_tables()
    config = measure.config_from(args, num_data=1)
    limit = SUBCARRIER_SHARE * air.SUBCARRIER_SPACING
    print(f"frequency: {args.packets} packets, {args.profile} channel, {args.snr:g} dB, "
          f"offsets uniform within +-{args.max_offset / 1e6:g} MHz, {args.antennas} antenna(s)")
    print(f"settings: {measure.describe(config)}")

    coarse = []
    corrected = []
    failed = 0
    for index in range(args.packets):
        rng = np.random.default_rng([index, 11])
        offset = rng.uniform(-args.max_offset, args.max_offset)
        packet = air.transmit(tables, 1, lead=700, tail=1400, seed=args.seed + "/payload", packet=index)
        capture = channel.receive(packet, num_ant=args.antennas, profile=args.profile, snr_db=args.snr,
                                  offset_hz=offset, seed=args.seed + "/frequency", index=index)
        result = rx.receive(capture.samples, tables, config)
        if not result.packets or result.packets[0].estimate is None:
            failed += 1
            corrected.append(np.inf)
            measure.progress(index + 1, args.packets, f"failed {failed}")
            continue

        # Compare the increments in force with the true offset
        packet_result = result.packets[0]
        coarse.append(offset - increment_hz(packet_result.incr))
        final = packet_result.incr - packet_result.estimate.delta
        corrected.append(offset - increment_hz(final))
        measure.progress(index + 1, args.packets, f"failed {failed}")

    if not coarse:
        measure.fail("no packet reached the channel estimator")
    coarse = np.array(coarse)
    corrected = np.array(corrected)
    rms = np.sqrt(np.mean(coarse ** 2))
    p99 = np.percentile(np.abs(corrected), 99)
    corrected = corrected[np.isfinite(corrected)]
    print(f"packets without an estimate (counted as failures after the long pair): {failed}")
    print(f"coarse residual: RMS {rms / 1e3:.2f} kHz, worst {np.max(np.abs(coarse)) / 1e3:.2f} kHz")
    print(f"frequency figure (short preamble): RMS residual {rms / 1e3:.2f} kHz, target below "
          f"{limit / 1e3:.1f} kHz: {measure.verdict(rms < limit)}")
    print(f"frequency figure (after long pair): 99th percentile {p99 / 1e3:.2f} kHz, RMS "
          f"{np.sqrt(np.mean(corrected ** 2)) / 1e3:.2f} kHz, target below {limit / 1e3:.1f} kHz for 99%: "
          f"{measure.verdict(p99 < limit)}")


if __name__ == "__main__":
    main()
