#!/usr/bin/env python3
"""Fine timing measurement."""

import multiprocessing
import time
from collections import Counter

import numpy as np

from ck_model import air, channel, measure, rx

PROFILES = ("indoor", "dense")
OUTCOMES = ("inside", "early", "late", "rejected")

# Per-process state, built once by the pool's initializer
job = {}


def start_job(args):
    job["args"] = args
    job["tables"] = air.make_tables()
    job["config"] = measure.config_from(args, num_data=1)


def run_packet(task):
    """Receive one packet and judge its LS1 window against the clean range of every antenna."""
    profile, snr, stream, index = task
    args = job["args"]
    tables = job["tables"]
    config = job["config"]
    rng = np.random.default_rng([index, 7])
    offset = rng.uniform(-args.max_offset, args.max_offset)
    packet = air.transmit(tables, 1, lead=700, tail=1400, seed=args.seed + "/payload", packet=index)
    capture = channel.receive(packet, num_ant=args.antennas, profile=profile, snr_db=snr,
                              offset_hz=offset, seed=args.seed + stream, index=index,
                              shared_delays=not args.independent_delays)
    masked, metrics = rx.prepare(capture.samples, tables, config)
    events, result, _, _ = rx.acquire(masked, tables, config, metrics)
    stage, abandoned = measure.rejections(events, result, metrics, config)

    # Compare the window start with the first path and the last path less the prefix
    first = packet.ls1_body + min(p.first for p in capture.profiles)
    last = packet.ls1_body + max(p.first + p.spread for p in capture.profiles)
    low = last - packet.cp
    inside_conditions = all(p.spread < 48 and p.strongest_delay <= 40 for p in capture.profiles)
    error = 0
    if stage is not None:
        outcome = "rejected"
    elif result.decision.start < low:
        outcome = "early"
        error = result.decision.start - low
    elif result.decision.start > first:
        outcome = "late"
        error = result.decision.start - first
    else:
        outcome = "inside"
    return {"outcome": outcome, "stage": stage, "abandoned": abandoned, "error": error,
            "conditions": inside_conditions}


def run_set(pool, name, profile, snr, stream, packets):
    """Measure one profile and SNR over packets, reporting progress as results arrive."""
    tasks = [(profile, snr, stream, index) for index in range(packets)]
    outcomes = Counter()
    stages = Counter()
    abandoned = Counter()
    errors = []
    outside = 0
    began = time.time()
    for done, item in enumerate(pool.imap_unordered(run_packet, tasks, chunksize=20), 1):
        outcomes[item["outcome"]] += 1
        if item["stage"]:
            stages[item["stage"]] += 1
        abandoned.update(item["abandoned"])
        if item["error"]:
            errors.append(item["error"])
        outside += not item["conditions"]
        measure.progress(done, packets, f"{name}: inside {outcomes['inside']}, rejected {outcomes['rejected']}")

    if packets == 0:
        measure.fail(f"no packets for {name}")
    inside = outcomes["inside"] / packets
    acquired = 1 - outcomes["rejected"] / packets
    print(f"{name}: outcomes {dict((key, outcomes[key]) for key in OUTCOMES)}")
    print(f"{name}: packets rejected by stage {dict((key, stages[key]) for key in measure.STAGES)}")
    print(f"{name}: false triggers by stage {dict((key, abandoned[key]) for key in measure.STAGES[:3])}")
    if outside:
        print(f"{name}: {outside} packets have a channel outside the target's delay conditions, counted as drawn")
    if errors:
        print(f"{name}: distance outside the range (samples), median {np.median(np.abs(errors)):.0f}, "
              f"worst {np.max(np.abs(errors))}")
    print(f"{name}: {time.time() - began:.0f} s")
    return inside, acquired


def main():
    parse = measure.parser("Share of packets whose LS1 window starts in the ISI-free prefix", 5000)
    parse.add_argument("--snr", type=float, default=10.0)
    parse.add_argument("--acquire-snr", type=float, default=30.0, help="SNR of the dense acquisition count")
    parse.add_argument("--acquire-packets", type=int, default=None, help="packets of the acquisition count")
    parse.add_argument("--profiles", default=",".join(PROFILES))
    parse.add_argument("--max-offset", type=float, default=0.0, help="carrier offset range in Hz")
    parse.add_argument("--independent-delays", action="store_true", help="draw each antenna's delays anew")
    parse.add_argument("--processes", type=int, default=2)
    args = parse.parse_args()
    acquire_packets = args.packets if args.acquire_packets is None else args.acquire_packets
    config = measure.config_from(args, num_data=1)
    profiles = [name for name in args.profiles.split(",") if name]
    print(f"timing: {args.packets} packets per profile ({', '.join(profiles)}) at {args.snr:g} dB per antenna, "
          f"{acquire_packets} dense packets at {args.acquire_snr:g} dB, CP 64, {args.antennas} antenna(s), "
          f"offsets up to {args.max_offset / 1e6:g} MHz, {args.processes} process(es)")
    print(f"settings: {measure.describe(config)}")

    figures = []
    began = time.time()
    with multiprocessing.get_context("fork").Pool(args.processes, start_job, (args,)) as pool:
        for profile in profiles:
            stream = "/timing" if profile == "indoor" else f"/timing/{profile}"
            inside, _ = run_set(pool, f"{profile} {args.snr:g} dB", profile, args.snr, stream, args.packets)
            figures.append((f"timing figure ({profile})", inside, "of packets inside the ISI-free prefix"))
        if acquire_packets:
            name = f"dense {args.acquire_snr:g} dB"
            _, acquired = run_set(pool, name, "dense", args.acquire_snr, "/acquire/dense", acquire_packets)
            figures.append(("acquisition figure (dense)", acquired, "of packets acquired with a passing decision"))

    if not figures:
        measure.fail("no profile measured")
    target = measure.TARGET_TIMING
    for label, share, text in figures:
        print(f"{label}: {100 * share:.2f}% {text}, target at least {100 * target:.0f}%: "
              f"{measure.verdict(share >= target)}")
    print(f"total {time.time() - began:.0f} s")


if __name__ == "__main__":
    main()
