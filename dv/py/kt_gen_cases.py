#!/usr/bin/env python3
"""Write the case specs of the adaptive and approximate modes into dv/tests/cases/.

The specs are generated files: edit this script and run it again instead of editing them.
"""
import argparse
import json
import pathlib

CASE_DIR = pathlib.Path(__file__).resolve().parents[2] / "dv" / "tests" / "cases"
GENERATOR = "dv/py/kt_gen_cases.py"

# tau 2^-5 keeps the Lemma 4 bound of every passing step at -30 dB
ACCURACY_TAU = 0.03125
# Q0.16 cannot hold 1, so this is the largest tau, which promotes only steps that need not converge
LOOSEST_TAU = 65535 / 65536


def spec(name, seed, jobs, defaults, **extra):
    result = {"name": name, "generator": GENERATOR, "seed": seed}
    result.update(extra)
    result["defaults"] = defaults
    result["jobs"] = jobs
    return result


# TARGET 2, ADAPTIVE HALF

def adaptive_accuracy():
    jobs = []
    for spread in (0.01, 0.03):
        for snr in (0.0, 10.0, 20.0, 30.0):
            jobs.append({"snr_db": snr, "channel": {"model": "multipath", "delay_spread": spread}})
    return spec("adaptive_accuracy", 21, jobs,
                {"antennas": 64, "layers": 8, "rbs": 24, "modulation": "256qam", "mode": "adaptive",
                 "spacing": 12, "tau": ACCURACY_TAU, "check": ["symbols", "flags", "status"]},
                target_db=-30.0)


# APPROXIMATE MODE, REPORTED

def approximate_report():
    jobs = []
    for layers in (4, 8):
        for terms in (1, 2, 3):
            for initializer in (0, 1):
                jobs.append({"layers": layers, "terms": terms, "initializer": initializer})
    return spec("approximate_report", 22, jobs,
                {"antennas": 64, "rbs": 2, "modulation": "64qam", "snr_db": 20.0, "mode": "approximate",
                 "tau": LOOSEST_TAU, "alpha": 0.0,
                 "channel": {"model": "multipath", "delay_spread": 0.03},
                 "check": ["report", "flags", "status"]})


# TARGET 3, STRESS SET

def stress_robustness():
    # Delay spreads near 0.5% put the residual of many steps close to tau, so both outcomes occur.
    multipath = {"model": "multipath", "delay_spread": 0.005}
    jobs = [
        # adaptive, ill-conditioned but smooth in frequency
        {"channel": dict(multipath, correlated=30.0)},
        {"antennas": 32, "channel": dict(multipath, correlated=300.0), "tau": 0.125},
        # adaptive, near-far
        {"channel": dict(multipath, near_far_db=30.0, delay_spread=0.004)},
        {"antennas": 16, "layers": 4, "spacing": 6, "channel": dict(multipath, near_far_db=40.0)},
        # adaptive, channel steps inside a group
        {"channel": {"model": "multipath", "delay_spread": 0.002, "step_at": 30}},
        {"antennas": 32, "layers": 4, "spacing": 4,
         "channel": {"model": "multipath", "delay_spread": 0.002, "step_at": 41, "near_far_db": 20.0}},
        # approximate, every initializer and term count, with tau near the typical residual
        {"mode": "approximate", "layers": 4, "terms": 1, "initializer": 0, "tau": 0.1875,
         "channel": {"model": "rayleigh"}},
        {"mode": "approximate", "layers": 4, "terms": 2, "initializer": 1, "tau": 0.125,
         "channel": dict(multipath, correlated=10.0)},
        {"mode": "approximate", "layers": 3, "terms": 3, "initializer": 0, "tau": 0.03125,
         "channel": {"model": "rayleigh", "near_far_db": 10.0}},
        {"mode": "approximate", "terms": 3, "initializer": 1, "tau": 0.5,
         "channel": {"model": "multipath", "delay_spread": 0.002, "step_at": 50}},
    ]
    return spec("stress_robustness", 23, jobs,
                {"antennas": 64, "layers": 8, "rbs": 8, "modulation": "16qam", "snr_db": 25.0,
                 "mode": "adaptive", "spacing": 12, "tau": 0.0625,
                 "check": ["robustness", "flags", "status"]})


# ERROR BOUND AT A LARGE POWER SPREAD

def stress_bound():
    # Layers spread evenly over 40 dB, with tau loose enough that most steps pass. Near-static
    # channels leave b so small that the quantization term decides the bound. Approximate mode
    # steps at this spread only with few layers or at low SNR, where the noise term helps the
    # diagonal initializer. The near-far jobs of the stress set follow.
    def spread(model, delay=None):
        channel = {"model": model, "near_far_db": 40.0}
        if delay is not None:
            channel["delay_spread"] = delay
        return channel

    jobs = [
        {"channel": spread("multipath", 0.0005)},
        {"layers": 2, "channel": spread("multipath", 0.001)},
        {"spacing": 4, "snr_db": 40.0, "channel": spread("multipath", 0.00002)},
        {"layers": 16, "rbs": 4, "spacing": 4, "snr_db": 40.0, "channel": spread("multipath", 0.00002)},
        {"antennas": 16, "layers": 4, "spacing": 4, "snr_db": 40.0, "channel": spread("multipath", 0.00002)},
        {"mode": "approximate", "layers": 2, "terms": 3, "initializer": 1, "channel": spread("rayleigh")},
        {"mode": "approximate", "layers": 2, "terms": 3, "initializer": 1, "snr_db": 0.0, "channel": spread("rayleigh")},
        {"mode": "approximate", "terms": 3, "initializer": 1, "snr_db": 0.0, "channel": spread("rayleigh")},
        {"mode": "approximate", "layers": 2, "terms": 3, "initializer": 1, "snr_db": 40.0,
         "channel": spread("multipath", 0.00002)},
        # near-far jobs of stress_robustness
        {"tau": 0.0625, "channel": {"model": "multipath", "delay_spread": 0.004, "near_far_db": 30.0}},
        {"antennas": 16, "layers": 4, "spacing": 6, "tau": 0.0625,
         "channel": {"model": "multipath", "delay_spread": 0.005, "near_far_db": 40.0}},
        {"antennas": 32, "layers": 4, "spacing": 4, "tau": 0.0625,
         "channel": {"model": "multipath", "delay_spread": 0.002, "step_at": 41, "near_far_db": 20.0}},
        {"mode": "approximate", "layers": 3, "terms": 3, "initializer": 0, "tau": 0.03125,
         "channel": {"model": "rayleigh", "near_far_db": 10.0}},
    ]
    return spec("stress_bound", 27, jobs,
                {"antennas": 64, "layers": 8, "rbs": 8, "modulation": "16qam", "snr_db": 30.0,
                 "mode": "adaptive", "spacing": 12, "tau": LOOSEST_TAU, "check": ["flags", "status"]})


# CORNER CASE AND DESIGN-REVIEW ROWS

def corner_boundary_step():
    # Groups start at RB boundaries, so a step on one needs no promotion, while a step one
    # subcarrier before the end of the allocation leaves the last subcarrier on its own.
    step = {"model": "multipath", "delay_spread": 0.002}
    jobs = [
        {"mode": "exact", "channel": dict(step, step_at=96)},
        {"channel": dict(step, step_at=96)},
        {"channel": dict(step, step_at=191), "check": ["symbols", "flags", "status", "robustness"]},
        {"mode": "exact", "channel": dict(step, step_at=191)},
    ]
    return spec("corner_boundary_step", 24, jobs,
                {"antennas": 64, "layers": 8, "rbs": 16, "snr_db": 25.0, "mode": "adaptive",
                 "spacing": 12, "tau": ACCURACY_TAU, "check": ["symbols", "flags", "status"]},
                target_db=-30.0)


def review_bases():
    # N0 = 0 with two identical users loads every base; the steps from a loaded base must fail.
    identical = {"model": "rayleigh", "identical": [0, 1]}
    jobs = [
        {"mode": "adaptive", "spacing": 12, "channel": identical},
        {"mode": "adaptive", "spacing": 3, "channel": identical},
        {"mode": "approximate", "terms": 1, "initializer": 1, "channel": identical},
        {"mode": "approximate", "terms": 3, "initializer": 0, "channel": identical},
    ]
    return spec("review_bases", 25, jobs,
                {"antennas": 64, "layers": 8, "rbs": 2, "snr_db": 30.0, "regularization": 0.0,
                 "tau": 0.25, "check": ["flags", "status", "robustness"]})


def review_spread():
    # Two layers 36 dB apart at small delay spreads: the residual of the layer-scaled matrices
    # passes tau on most of these steps, and only the norm weighted by the layer exponents fails.
    jobs = [
        {"channel": {"model": "multipath", "delay_spread": 0.003, "near_far_db": 36.0}},
        {"channel": {"model": "multipath", "delay_spread": 0.005, "near_far_db": 36.0}, "snr_db": 40.0},
        {"mode": "approximate", "terms": 2, "initializer": 1,
         "channel": {"model": "multipath", "delay_spread": 0.003, "near_far_db": 36.0}},
    ]
    return spec("review_spread", 26, jobs,
                {"antennas": 64, "layers": 2, "rbs": 8, "modulation": "16qam", "snr_db": 30.0,
                 "mode": "adaptive", "spacing": 12, "tau": ACCURACY_TAU,
                 "check": ["symbols", "flags", "status", "robustness"]},
                target_db=-30.0)


SPECS = (adaptive_accuracy, approximate_report, stress_robustness, stress_bound, corner_boundary_step,
         review_bases, review_spread)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=str(CASE_DIR), help="folder for the specs")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for make in SPECS:
        data = make()
        path = out / f"{data['name']}.json"
        path.write_text(json.dumps(data, indent=2) + "\n")
        print(f"wrote {path}")


if __name__ == "__main__":
    main()
