"""Settings and helpers shared by the measurement scripts."""

import argparse
import sys

import numpy as np

from . import rx, timing
from .chest import RESET_THRESHOLDS, flat_taps, reset_taps

TARGET_TIMING = 0.99
TARGET_RESIDUAL_HZ = 44.9e3
TARGET_EVM_GAP_DB = 0.5
TARGET_ADDED_EVM_DB = 0.3

# Stages that can reject a packet, in the order the receiver meets them
STAGES = ("plateau", "confirm", "fall", "window", "ls1_peak", "ls2_check")
REASON_STAGES = {timing.REASON_LATE: "window", timing.REASON_NO_PATH: "ls1_peak",
                 timing.REASON_POLARITY: "ls2_check", timing.REASON_WEAK: "ls2_check"}

# Register reset values of the settings below
RESET_CONFIRM_FRAC = 20
RESET_FALL_TIMEOUT = 1152
RESET_NC = 56
RESET_BACKOFF = 8
RESET_TOL = 16
RESET_SEARCH_OFFSET = -32
RESET_SEARCH_LEN = 480


def parser(description, packets):
    parse = argparse.ArgumentParser(description=description)
    parse.add_argument("--packets", type=int, default=packets, help="number of packets")
    parse.add_argument("--antennas", type=int, default=1)
    parse.add_argument("--nc", type=int, default=RESET_NC, help="energy window")
    parse.add_argument("--backoff", type=int, default=RESET_BACKOFF)
    parse.add_argument("--tol", type=int, default=RESET_TOL)
    parse.add_argument("--search-offset", type=int, default=RESET_SEARCH_OFFSET)
    parse.add_argument("--search-len", type=int, default=None,
                       help="LS1 positions, when absent the reset value or the most allowed if fewer")
    parse.add_argument("--confirm-frac", type=int, default=RESET_CONFIRM_FRAC, help="detector confirm threshold in 1/256")
    parse.add_argument("--smooth-widest", type=int, default=None,
                       help="half-width of flat smoothing windows in every set, 0 to 8; the register reset windows when absent")
    parse.add_argument("--smooth-thr", type=int, nargs=2, default=RESET_THRESHOLDS, metavar=("T1", "T2"),
                       help="coherence thresholds of the smoothing set choice, in 1/65536")
    parse.add_argument("--seed", default="measure")
    return parse


def config_from(args, num_data, cp_long=0):
    """Receiver settings of a measurement."""
    config = rx.RxConfig(cp_long=cp_long, num_data=num_data)
    period = config.period
    config.timing.nc = args.nc
    config.timing.backoff = args.backoff
    config.timing.tol = args.tol
    config.timing.search_offset = args.search_offset
    longest = min(period - args.nc - 2 * args.tol, period - args.backoff - args.tol)
    config.timing.search_len = min(RESET_SEARCH_LEN, longest) if args.search_len is None else args.search_len
    config.detect.confirm_frac = args.confirm_frac
    config.detect.fall_timeout = RESET_FALL_TIMEOUT
    config.chest.smooth_en = 1
    if args.smooth_widest is None:
        config.chest.smooth_taps = reset_taps()
    else:
        config.chest.smooth_taps = flat_taps(args.smooth_widest)
    config.chest.smooth_thr = tuple(args.smooth_thr)
    config.ant_mask = (1 << args.antennas) - 1
    return config


def describe(config):
    t = config.timing
    k = config.track
    return (f"confirm {config.detect.confirm_frac}/256, Nc {t.nc}, back-off {t.backoff}, tol {t.tol}, search offset {t.search_offset}, "
            f"search length {t.search_len}, FFT schedule {config.fft_shift:#05x}, "
            f"smoothing {smooth_text(config)}, "
            f"tracker gains {k.phase_gain}/{k.freq_gain}/{k.slope_gain}/{k.rate_gain}, "
            f"NCO {k.nco_en}, slips {k.slip_en}, out scale {config.eq.out_scale}")


def smooth_text(config):
    if not config.chest.smooth_en:
        return "off"
    taps = np.asarray(config.chest.smooth_taps)
    kind = "reset" if np.array_equal(taps, reset_taps()) else "flat" if np.array_equal(taps, flat_taps(
        int(np.count_nonzero(taps[0, -1])) - 1)) else "custom"
    t1, t2 = config.chest.smooth_thr
    return f"{kind} window sets, thresholds {t1}/{t2}"


def progress(done, total, text):
    step = max(1, total // 10)
    if done % step == 0 or done == total:
        print(f"  {done}/{total} {text}", flush=True)


def fail(message):
    print(f"cannot compute: {message}", flush=True)
    sys.exit(1)


def verdict(met):
    return "meets target" if met else "MISSES target"


def evm_db(values, reference):
    error = np.mean(np.abs(values - reference) ** 2) / np.mean(np.abs(reference) ** 2)
    return 10 * np.log10(error)


def false_trigger_stage(sample, trigger, metrics, config):
    """Stage whose test ended a trigger in a false trigger at sample."""
    end = trigger + max(1, config.detect.acc_len)
    if sample < end or (sample == end and not metrics.plateau[sample]):
        return "plateau"
    return "confirm" if sample == end else "fall"


def rejections(events, packet, metrics, config):
    """Stage that rejected a packet (None when its timing decision passed) and its false triggers.

    A packet never triggered is rejected by the plateau. A packet that the
    detector gave up on is rejected by the stage of its first false trigger,
    because a trigger taken again after it starts too late in the short
    section to hold.
    """
    trigger = None
    abandoned = []
    for kind, sample in events:
        if kind == "agc_freeze":
            trigger = sample
        elif kind == "false_trig":
            abandoned.append(false_trigger_stage(sample, trigger, metrics, config))
    if packet is not None:
        return REASON_STAGES.get(packet.decision.reason), abandoned
    return (abandoned[0] if abandoned else "plateau"), abandoned
