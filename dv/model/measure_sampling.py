#!/usr/bin/env python3
"""Added EVM from a sampling clock offset."""


from ck_model import air, measure

from measure_evm import error_powers, to_db


def main():
    parse = measure.parser("EVM added by a sampling offset over 64-symbol packets", 10)
    parse.add_argument("--ppm", type=float, default=40.0)
    parse.add_argument("--symbols", type=int, default=64)
    parse.add_argument("--modulation", default="64qam")
    parse.add_argument("--max-offset", type=float, default=0.0)
    parse.add_argument("--snrs", default="20,30")
    args = parse.parse_args()
    tables = air.make_tables()
    config = measure.config_from(args, num_data=args.symbols)
    print(f"sampling: {args.packets} packets of {args.symbols} {args.modulation} symbols, AWGN, "
          f"{args.ppm:g} ppm against 0 ppm on the same payloads and noise, {args.antennas} antenna(s)")
    print(f"settings: {measure.describe(config)}")

    computed = 0
    for snr in (float(value) for value in args.snrs.split(",")):
        clean = error_powers(config, tables, args, "awgn", ppm=0.0, snr=snr)
        moved = error_powers(config, tables, args, "awgn", ppm=args.ppm, snr=snr)
        if clean["reference"] == 0 or moved["reference"] == 0:
            print(f"{snr:g} dB: every packet failed")
            continue
        computed += 1
        added = to_db(moved, "fixed") - to_db(clean, "fixed")
        added_float = to_db(moved, "float") - to_db(clean, "float")
        baseline_gap = to_db(clean, "fixed") - to_db(clean, "float")

        # A baseline far from the float receiver makes the added figure meaningless
        sound = baseline_gap <= measure.TARGET_EVM_GAP_DB
        role = "target" if snr == 20.0 else "reported"
        met = sound and added < measure.TARGET_ADDED_EVM_DB
        text = f"below {measure.TARGET_ADDED_EVM_DB} dB: {measure.verdict(met)}" if snr == 20.0 else "reported only"
        if not sound:
            print(f"baseline at 0 ppm is {baseline_gap:.2f} dB off the float receiver, so the added figure "
                  f"does not isolate the sampling offset")
        print(f"sampling figure ({snr:g} dB, {role}): fixed EVM {to_db(clean, 'fixed'):.2f} dB at 0 ppm, "
              f"{to_db(moved, 'fixed'):.2f} dB at {args.ppm:g} ppm, added {added:.2f} dB "
              f"(float receiver {added_float:.2f} dB), gap to float at {args.ppm:g} ppm "
              f"{to_db(moved, 'fixed') - to_db(moved, 'float'):.2f} dB, failed {clean['failed']}+{moved['failed']}, {text}")
    if computed == 0:
        measure.fail("no SNR gave a figure")


if __name__ == "__main__":
    main()
