#!/usr/bin/env python3
"""Trigger-to-fall distance of real packets."""

import multiprocessing
import sys
import time

import numpy as np

from ck_model import air, channel, detect, measure, rx

PROFILES = ("indoor", "dense")
MARGIN = 64
UNLIMITED_TIMEOUT = 4095

job = {}


def start_job(args):
    job["args"] = args
    job["tables"] = air.make_tables()
    config = measure.config_from(args, num_data=1)
    config.detect.plateau_hold = args.hold
    config.detect.acc_len = args.acc_len

    # Let the fall run as long as the field allows, so that the timeout hides no long fall
    config.detect.fall_timeout = UNLIMITED_TIMEOUT
    job["config"] = config


def run_packet(task):
    """Detect one packet of the timing measurement and measure its trigger and fall."""
    profile, stream, index = task
    args = job["args"]
    tables = job["tables"]
    config = job["config"]
    packet = air.transmit(tables, 1, lead=700, tail=1400, seed=args.seed + "/payload", packet=index)
    capture = channel.receive(packet, num_ant=args.antennas, profile=profile, snr_db=args.snr,
                              seed=args.seed + stream, index=index)
    masked, metrics = rx.prepare(capture.samples, tables, config)
    found = detect.detect(masked, tables.short_coef, config.detect, met=metrics)
    start = packet.short_start + min(p.first for p in capture.profiles)
    spread = max(p.spread for p in capture.profiles)
    if found.acquisition is None:
        return {"acquired": False, "spread": spread}
    falls = [event for event in found.events if event.kind == "fall_valid"]
    trigger = found.acquisition.trigger
    fall_end = falls[-1].strobe
    return {"acquired": True, "distance": fall_end - trigger, "trigger": trigger - start,
            "fall_end": fall_end - start, "spread": spread}


def run_profile(pool, profile, packets):
    """Measure one profile, reporting progress as results arrive."""
    stream = "/timing" if profile == "indoor" else f"/timing/{profile}"
    tasks = [(profile, stream, index) for index in range(packets)]
    rows = []
    for done, row in enumerate(pool.imap_unordered(run_packet, tasks, chunksize=20), 1):
        rows.append(row)
        acquired = sum(r["acquired"] for r in rows)
        measure.progress(done, packets, f"{profile}: {acquired} acquired")
    return rows


def main():
    parse = measure.parser("Distance from the trigger to the sample that completes the plateau fall", 5000)
    parse.add_argument("--snr", type=float, default=10.0)
    parse.add_argument("--hold", type=int, default=32, help="plateau_hold")
    parse.add_argument("--acc-len", type=int, default=512, help="acc_len")
    parse.add_argument("--profiles", default=",".join(PROFILES))
    parse.add_argument("--processes", type=int, default=2)
    args = parse.parse_args()
    profiles = [name for name in args.profiles.split(",") if name]
    print(f"fall distance: {args.packets} packets per profile ({', '.join(profiles)}) at {args.snr:g} dB, "
          f"hold {args.hold}, acc_len {args.acc_len}, fall timeout {UNLIMITED_TIMEOUT} while measuring",
          flush=True)

    began = time.time()
    worst = None
    with multiprocessing.get_context("fork").Pool(args.processes, start_job, (args,)) as pool:
        for profile in profiles:
            rows = run_profile(pool, profile, args.packets)
            acquired = [r for r in rows if r["acquired"]]
            if not acquired:
                measure.fail(f"no {profile} packet reached its plateau fall")
            distances = np.array([r["distance"] for r in acquired])
            longest = acquired[int(np.argmax(distances))]
            print(f"{profile}: {len(acquired)} of {len(rows)} acquired, trigger to fall median "
                  f"{np.median(distances):.0f}, largest {longest['distance']} samples (trigger at "
                  f"{longest['trigger']}, fall complete at {longest['fall_end']} from the first path's "
                  f"short section start, spread {longest['spread']})", flush=True)
            print(f"{profile}: trigger from the short section start, earliest "
                  f"{min(r['trigger'] for r in acquired)}; fall complete, latest "
                  f"{max(r['fall_end'] for r in acquired)}", flush=True)
            worst = longest["distance"] if worst is None else max(worst, longest["distance"])

    limit = measure.RESET_FALL_TIMEOUT - MARGIN
    verdict = "below" if worst < limit else "NOT below"
    print(f"fall distance: largest {worst} samples, {verdict} {limit} ({measure.RESET_FALL_TIMEOUT} less {MARGIN}); "
          f"{time.time() - began:.0f} s", flush=True)
    return 0 if worst < limit else 1


if __name__ == "__main__":
    sys.exit(main())
