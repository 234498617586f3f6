"""Settings and helpers shared by the measurement scripts."""

import argparse
import sys

import numpy as np

from . import rx
from .chest import flat_taps

TARGET_TIMING = 0.99
TARGET_RESIDUAL_HZ = 44.9e3
TARGET_EVM_GAP_DB = 0.5
TARGET_ADDED_EVM_DB = 0.3

# Seven-tap flat smoother, noise gain near 1/7
SMOOTH_WIDEST = 3


def parser(description, packets):
    parse = argparse.ArgumentParser(description=description)
    parse.add_argument("--packets", type=int, default=packets, help="number of packets")
    parse.add_argument("--antennas", type=int, default=1)
    parse.add_argument("--nc", type=int, default=64, help="energy window")
    parse.add_argument("--backoff", type=int, default=1)
    parse.add_argument("--tol", type=int, default=16)
    parse.add_argument("--search-offset", type=int, default=-32)
    parse.add_argument("--search-len", type=int, default=None, help="LS1 positions, the most allowed when absent")
    parse.add_argument("--confirm-frac", type=int, default=40, help="detector confirm threshold in 1/256")
    parse.add_argument("--smooth-widest", type=int, default=SMOOTH_WIDEST,
                       help="half-width of the flat smoother, 0 to 4")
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
    longest = period - args.nc - 2 * args.tol
    config.timing.search_len = longest if args.search_len is None else args.search_len
    config.detect.confirm_frac = args.confirm_frac
    config.chest.smooth_en = 1
    config.chest.smooth_taps = flat_taps(args.smooth_widest)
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
    centre = config.chest.smooth_taps[4]
    return f"{2 * int(np.count_nonzero(centre)) - 1} taps {[int(tap) for tap in centre[centre != 0]]}"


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
