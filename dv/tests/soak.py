#!/usr/bin/env python3
# Random soak of the two-die testbench (usage: dv/tests/soak.py [runs] [first seed] [jobs] [kinds])

import math
import os
import random
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BINARY = os.path.join(ROOT, "build", "verif", "obj", "mh_tb_top")
OUT = os.path.join(ROOT, "build", "soak")

# Ratios every soak must meet, on top of random ones
NAMED_RATIOS = [(1, 1), (1, 4), (31, 32), (8, 31), (1, 2), (7, 8)]
VALID_RATIOS = [(p, q) for q in range(1, 33) for p in range(1, q + 1)
                if math.gcd(p, q) == 1 and 4 * p >= q]
CORRUPT_RATES = ["0", "1/1000", "1/100", "1/30"]
KINDS = ["traffic"] * 4 + ["corrupt"] * 2 + ["ratio_change"] * 2 + ["reset"] * 3 + \
        ["reset_full", "sync", "retrain"]

# Kinds that only a list of kinds on the command line asks for
AIMED_KINDS = ["reset_split", "reset_full_short", "ratio_change_replay", "corrupt_tail",
               "corrupt_ack", "credits_8_31", "sync_after_reset"]

# Test run by each kind that is not a test of its own
KIND_TESTS = {"corrupt": "traffic", "reset_split": "reset", "reset_full_short": "reset_full",
              "ratio_change_replay": "ratio_change", "corrupt_tail": "traffic",
              "corrupt_ack": "traffic", "credits_8_31": "traffic"}


def pick_ratio(rng):
    p, q = rng.choice(NAMED_RATIOS) if rng.random() < 0.5 else rng.choice(VALID_RATIOS)
    return p, q


def ratio_text(ratio):
    return "%d/%d" % ratio


def long_delay(rng):
    return rng.randint(28, 32) if rng.random() < 0.5 else rng.randint(0, 32)


def length_range(rng, low=0):
    first = rng.randint(low, 3)
    return "%d-%d" % (first, rng.randint(first, 3))


# Draw the settings shared by every kind
def base_settings(rng, name, kind, seed):
    ratio_a, ratio_b = pick_ratio(rng), pick_ratio(rng)
    keys = {
        "name": name,
        "test": kind,
        "ratio_a": ratio_text(ratio_a),
        "ratio_b": ratio_text(ratio_b),
        "phase_a": rng.randrange(ratio_a[1]),
        "phase_b": rng.randrange(ratio_b[1]),
        "delay": rng.randint(0, 32),
        "seed": seed,
    }
    return keys


# Draw port traffic, with backpressure when asked
def traffic_settings(rng, keys, low_rate=0.1, low_ready=0.2, backpressure=True, min_len=0):
    for port in ("msg", "axis"):
        keys[port + ".rate"] = round(rng.uniform(low_rate, 1.0), 2) if rng.random() < 0.7 else 1
        keys[port + ".len"] = length_range(rng, min_len)
        if backpressure and rng.random() < 0.5:
            keys[port + ".ready"] = round(rng.uniform(low_ready, 1.0), 2)
    if rng.random() < 0.6:
        keys["axis.sparse"] = round(rng.uniform(0, 0.5), 2)
        keys["axis.null"] = round(rng.uniform(0, 0.15), 2)
        keys["axis.last"] = round(rng.uniform(0, 0.6), 2)

    # Give one die its own rates now and then
    if backpressure and rng.random() < 0.3:
        die = rng.choice("ab")
        port = rng.choice(("msg", "axis"))
        keys["%s.%s.ready" % (die, port)] = round(rng.uniform(low_ready, 1.0), 2)


def weight_settings(rng, keys):
    for die in "ab":
        if rng.random() < 0.5:
            keys["weights_" + die] = "%d %d" % (rng.randint(0, 15), rng.randint(0, 15))


def make_traffic(rng, keys, corrupt):
    keys["cycles"] = rng.randint(3000, 15000)
    low_latency = not corrupt and rng.random() < 0.3
    traffic_settings(rng, keys)
    weight_settings(rng, keys)
    if corrupt:
        keys["corrupt_rate"] = rng.choice(CORRUPT_RATES[1:])
    elif rng.random() < 0.2:
        keys["corrupt_rate"] = "0"

    # Keep low-latency messages uncontended, as the bound assumes
    if low_latency:
        keys["msg.rate"] = round(rng.uniform(0.02, 0.1), 2)
        keys["msg.ll_rate"] = round(rng.uniform(0.2, 1.0), 2)
        keys.pop("msg.ready", None)
        for die in "ab":
            keys.pop("%s.msg.ready" % die, None)
            keys["ll_class_" + die] = rng.randint(0, 7)
    if rng.random() < 0.3:
        keys["check_counters"] = 1

    # Block one consumer for a while
    if not low_latency and rng.random() < 0.2:
        port = "%s.%s" % (rng.choice("ab"), rng.choice(("msg", "axis")))
        start = rng.randint(0, keys["cycles"] // 2)
        length = rng.randint(100, 3000)
        keys["block"] = "%s %d %d" % (port, start, start + length)
        keys["watchdog"] = length + 4000


def make_ratio_change(rng, keys):
    keys["change_die"] = rng.choice("ab")
    keys["changes"] = rng.randint(2, 8)
    keys["ratios"] = " ".join(ratio_text(pick_ratio(rng)) for _ in range(rng.randint(2, 5)))
    keys["max_stall"] = 96
    keys["check_credits"] = 1

    keys["corrupt_rate"] = rng.choice(CORRUPT_RATES)
    weight_settings(rng, keys)

    # Ratio changes are held to their stall limit under full traffic only
    keys["msg.rate"] = 1
    keys["msg.len"] = length_range(rng)
    keys["axis.rate"] = 1
    keys["axis.len"] = length_range(rng)


# Put a die at a ratio whose saturated ports fill every flit
def fast_ratio(rng, keys, die):
    ratio = rng.choice([(1, 1), (31, 32), (15, 16), (7, 8), (29, 32), (13, 14)])
    keys["ratio_" + die] = ratio_text(ratio)
    keys["phase_" + die] = rng.randrange(ratio[1])


# Change one die's ratio under full traffic while replays run, some of them for split tails
def make_ratio_change_replay(rng, keys):
    make_ratio_change(rng, keys)
    keys["delay"] = long_delay(rng)
    keys["corrupt_rate"] = rng.choice(CORRUPT_RATES[1:])
    # Aim at one split tail before the first change, while both dies run fast and full
    if rng.random() < 0.5:
        for die in "ab":
            fast_ratio(rng, keys, die)
        long_port = rng.choice(("msg", "axis"))
        for port in ("msg", "axis"):
            keys[port + ".len"] = "3-3" if port == long_port else rng.choice(("2-3", "3-3"))
        keys["corrupt_split_tails"] = 1


# Corrupt tails of split messages, and some of the NAKs that ask for them
def make_corrupt_tail(rng, keys):
    keys["delay"] = long_delay(rng)
    keys["cycles"] = rng.randint(4000, 15000)
    traffic_settings(rng, keys, low_rate=0.6, backpressure=False, min_len=1)
    weight_settings(rng, keys)

    # Fill every flit so that messages split, which takes long messages at full rate and fast
    # fabric clocks on both dies, because the receiver's pace returns the credits
    for die in "ab":
        fast_ratio(rng, keys, die)
    long_port = rng.choice(("msg", "axis"))
    for port in ("msg", "axis"):
        keys[port + ".rate"] = 1
        keys[port + ".len"] = "3-3" if port == long_port else rng.choice(("2-3", "3-3"))
    for key in ("axis.sparse", "axis.null"):
        keys.pop(key, None)
    tails = rng.randint(1, keys["cycles"] // 1500)
    keys["corrupt_split_tails"] = tails
    naks = rng.randint(0, tails)
    if naks:
        keys["corrupt_naks"] = naks
        keys["expect_timeouts"] = 1
    keys["check_counters"] = 1


# Corrupt a run of one die's words, acknowledgements included, longer than the replay timeout
def make_corrupt_ack(rng, keys):
    keys["delay"] = long_delay(rng)
    keys["cycles"] = rng.randint(4000, 10000)
    traffic_settings(rng, keys, low_rate=0.6)
    first = rng.randint(1200, 1000 + keys["cycles"] // 2)
    length = rng.randint(400, 700)
    die = rng.choice("ab")
    keys["corrupt_" + die] = ",".join(str(word) for word in range(first, first + length))
    keys["expect_timeouts"] = 1
    keys["check_counters"] = 1


# Run a die at 8/31 with receive buffers full, by blocked or stalled consumers
def make_credits_8_31(rng, keys):
    slow = rng.choice("ab")
    keys["ratio_" + slow] = "8/31"
    keys["phase_" + slow] = rng.randrange(31)
    far = "b" if slow == "a" else "a"
    if rng.random() < 0.5:
        keys["ratio_" + far] = rng.choice(["1/4", "8/31"])
        keys["phase_" + far] = rng.randrange(int(keys["ratio_" + far].split("/")[1]))
    keys["delay"] = long_delay(rng)
    for port in ("msg", "axis"):
        keys[port + ".rate"] = 1
        keys[port + ".len"] = length_range(rng)
    ports = [die + "." + port for die in "ab" for port in ("msg", "axis")]
    chosen = rng.sample(ports, rng.randint(1, 4))
    if rng.random() < 0.5:
        keys["test"] = "counters"
        keys["cycles"] = rng.randint(3000, 6000)
        keys["watchdog"] = 12000
        keys["stall"] = " ".join(chosen)
        keys["stall_corrupt_rate"] = rng.choice(["0", "1/200", "1/40"])
        keys["stall_hold"] = rng.randint(1000, 3000)
        # A lost NAK of a corrupted NUL needs no recovery, so no timeout is expected here
        if keys["stall_corrupt_rate"] != "0" and rng.random() < 0.6:
            keys["stall_naks"] = rng.randint(1, 2)
        return
    keys["cycles"] = rng.randint(8000, 14000)
    blocks = []
    for port in chosen:
        start = rng.randint(100, 1000)
        blocks.append("%s %d %d" % (port, start, start + rng.randint(3000, 6000)))
    keys["block"] = blocks
    keys["watchdog"] = 12000
    keys["expect_exhausted"] = " ".join(
        ("b" if port[0] == "a" else "a") + port[1:] for port in chosen)
    keys["check_counters"] = 1
    if rng.random() < 0.3:
        keys["corrupt_rate"] = rng.choice(CORRUPT_RATES[1:3])


# Move the first sync pulse after a link reset into the hyperperiod
def make_sync_after_reset(rng, keys):
    die = rng.choice("ab")
    ratio = pick_ratio(rng)
    while ratio[1] == 1:
        ratio = pick_ratio(rng)
    keys["ratio_" + die] = ratio_text(ratio)
    keys["phase_" + die] = rng.randrange(ratio[1])
    keys["target_die"] = die
    keys["sync_delay"] = rng.randint(1, ratio[1] - 1)
    keys["delay"] = long_delay(rng)
    keys["cycles"] = rng.randint(2000, 6000)
    keys["watchdog"] = 12000
    traffic_settings(rng, keys, low_rate=0.5)


def make_reset(rng, keys, split=False):
    domain = "link" if split else rng.choice(("link", "fabric", "apb"))
    keys["reset_die"] = rng.choice("ab")
    keys["reset_domain"] = domain
    when = ["now"] + (["far_full", "split"] if domain == "link" else []) + \
           (["apb_busy"] if domain == "apb" else []) + ["stalled"]
    keys["reset_when"] = "split" if split else rng.choice(when)
    keys["reset_length"] = rng.choice([1, 2, 3, rng.randint(4, 80)])
    keys["reset_after"] = rng.randint(300, 3000)
    if keys["reset_when"] in ("far_full", "stalled"):
        keys["msg.rate"] = 1
        keys["msg.len"] = length_range(rng, 1)
        keys["axis.rate"] = 1
        keys["axis.len"] = length_range(rng, 1)
    else:
        traffic_settings(rng, keys, low_rate=0.5, backpressure=False)
    if keys["reset_when"] == "split":
        keys["split_both"] = rng.choice([0, 1])
    if keys["reset_when"] == "far_full":
        far = "b" if keys["reset_die"] == "a" else "a"
        keys["stall"] = "%s.msg %s.axis" % (far, far)
        keys["stall_after"] = rng.randint(50, 500)
    elif keys["reset_when"] == "stalled":
        keys["stall"] = "a.msg a.axis b.msg b.axis"
        keys["stall_after"] = rng.randint(50, 500)
        keys["fill"] = rng.randint(0, 400)
    if domain == "link" and rng.random() < 0.3:
        keys["active_at_reset"] = 1
    if keys["reset_when"] == "now" and rng.random() < 0.3:
        keys["reset_accesses"] = rng.choice(("odd", "even"))


def make_reset_full(rng, keys, short=False):
    keys["reset_die"] = rng.choice("ab")
    keys["reset_domain"] = "link" if short else rng.choice(("link", "fabric", "apb"))
    keys["reset_length"] = rng.choice([1, 2, 3] if short else [1, 2, 3, rng.randint(4, 80)])
    keys["warm_up"] = rng.randint(200, 2000)
    keys["fill"] = rng.randint(300, 600)
    keys["msg.rate"] = 1
    keys["msg.len"] = length_range(rng)
    keys["axis.rate"] = 1
    keys["axis.len"] = length_range(rng)


def make_sync(rng, keys):
    keys["sync_die"] = rng.choice("ab")
    keys["sync_fault"] = rng.choice(("late", "missing"))
    keys["fault_after"] = rng.randint(300, 3000)
    traffic_settings(rng, keys, low_rate=0.5, backpressure=False)


def make_retrain(rng, keys):
    keys["retrain_cause"] = rng.choice(("software", "reserved_fmt"))
    keys["retrain_die"] = rng.choice("ab")
    keys["retrain_after"] = rng.randint(300, 3000)
    keys["cycles"] = rng.randint(2000, 5000)
    keys["watchdog"] = 6000
    traffic_settings(rng, keys, low_rate=0.3, low_ready=0.5)


# Write one case file and return its path and settings
def make_case(seed, kinds):
    rng = random.Random(seed)
    kind = kinds[seed % len(kinds)]
    test = KIND_TESTS.get(kind, kind)
    name = "soak_%d_%s" % (seed, kind)
    keys = base_settings(rng, name, test, seed)
    if kind in ("traffic", "corrupt"):
        make_traffic(rng, keys, kind == "corrupt")
    elif kind == "ratio_change":
        make_ratio_change(rng, keys)
    elif kind in ("reset", "reset_split"):
        make_reset(rng, keys, kind == "reset_split")
    elif kind in ("reset_full", "reset_full_short"):
        make_reset_full(rng, keys, kind == "reset_full_short")
    elif kind == "sync":
        make_sync(rng, keys)
    elif kind == "ratio_change_replay":
        make_ratio_change_replay(rng, keys)
    elif kind == "corrupt_tail":
        make_corrupt_tail(rng, keys)
    elif kind == "corrupt_ack":
        make_corrupt_ack(rng, keys)
    elif kind == "credits_8_31":
        make_credits_8_31(rng, keys)
    elif kind == "sync_after_reset":
        make_sync_after_reset(rng, keys)
    else:
        make_retrain(rng, keys)
    path = os.path.join(OUT, "cases", name + ".case")

    # Write a key that holds a list once per item
    with open(path, "w") as out:
        out.write("# Random soak case of seed %d\n" % seed)
        for key, value in keys.items():
            for item in value if isinstance(value, list) else [value]:
                out.write("%s = %s\n" % (key, item))
    return path, keys


def first_error(text):
    for line in text.splitlines():
        if re.search(r"%Error|%Warning|Assertion|FAIL|error:", line):
            return line.strip()
    return "no error line"


# Run one case and keep its log
def run_case(seed, timeout, kinds):
    path, keys = make_case(seed, kinds)
    log_path = os.path.join(OUT, "logs", keys["name"] + ".log")
    command = [BINARY, path, "+seed=%d" % seed, "+verilator+seed+%d" % seed,
               "+verilator+rand+reset+2"]
    started = time.time()
    try:
        done = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=timeout, text=True, errors="replace")
        text, code = done.stdout, done.returncode
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b"").decode(errors="replace") if isinstance(
            expired.stdout, bytes) else (expired.stdout or "")
        text += "\nFAIL time-out after %d s\n" % timeout
        code = -1
    with open(log_path, "w") as log:
        log.write(text)
    passed = code == 0 and re.search(r"^PASS ", text, re.M) is not None
    summary = "%s %s kind=%s seed=%d ratio=%s:%s D=%s %.1fs" % (
        "PASS" if passed else "FAIL", keys["name"], keys["test"], seed, keys["ratio_a"],
        keys["ratio_b"], keys["delay"], time.time() - started)
    if not passed:
        summary += "\n    " + first_error(text)
    return passed, summary


def main():
    runs = int(sys.argv[1]) if len(sys.argv) > 1 else 200
    first_seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1000
    jobs = min(int(sys.argv[3]) if len(sys.argv) > 3 else 3, 3)
    kinds = sys.argv[4].split(",") if len(sys.argv) > 4 else KINDS
    unknown = [kind for kind in kinds if kind not in KINDS + AIMED_KINDS]
    if unknown:
        print("soak: FAIL unknown kinds %s" % " ".join(unknown))
        return 1
    os.makedirs(os.path.join(OUT, "cases"), exist_ok=True)
    os.makedirs(os.path.join(OUT, "logs"), exist_ok=True)

    # Build the testbench through its own script, which also runs a smoke case
    print("soak: building the testbench", flush=True)
    build = subprocess.run([os.path.join(ROOT, "dv", "tb", "run_top.sh"), "smoke_1to1"],
                           cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if build.returncode != 0 or not os.path.exists(BINARY):
        print(build.stdout)
        print("soak: FAIL the testbench did not build or its smoke case failed")
        return 1

    # Run the cases, at most three at once
    print("soak: %d runs from seed %d, %d at once, kinds %s" % (
        runs, first_seed, jobs, " ".join(sorted(set(kinds)))), flush=True)
    failures = 0
    summary_path = os.path.join(OUT, "summary.txt")
    with open(summary_path, "a") as summary, ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_case, first_seed + i, 900, kinds) for i in range(runs)]
        for count, future in enumerate(futures, 1):
            passed, line = future.result()
            failures += 0 if passed else 1
            print("[%d/%d] %s" % (count, runs, line), flush=True)
            summary.write(line + "\n")
            summary.flush()
    print("soak: %d of %d runs passed" % (runs - failures, runs))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
