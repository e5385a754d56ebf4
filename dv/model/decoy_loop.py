"""Closed-loop decoy cases with frame sync: the transmitter's marker photons on the pilot's
grid, with the core's closed-loop model and check."""

import frames
import runs
from stimulus import TICKS_PER_CYCLE


def generate(case, case_path, out_dir):
    spec = case["frame_sync"]
    marker = frames.marker_bits(spec["marker_seed"], spec["marker_len"])
    case = dict(case)
    case["script"] = frames.expand_script(case, marker)
    delays = runs.delays_of(case)
    length = 256 * (int(spec["len_pilots_m1"]) + 1)
    quiet = [tuple(window) for window in case.get("quiet", [])]
    photons = frames.marker_photons(case, delays, length, marker, quiet)
    if not photons or photons[0][0] * TICKS_PER_CYCLE < 0:
        raise ValueError("no marker photon in the run")
    case["extra_hits"] = list(case.get("extra_hits", [])) + photons
    runs.run_core(case, case_path, out_dir)
    print("  %d marker photons" % len(photons))
    return 0


if __name__ == "__main__":
    raise SystemExit("run through abq_model.py")
