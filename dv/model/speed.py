"""Reference model speed on tenant traffic"""

import argparse
import hashlib
import random
import statistics
import time

from dv.model.mns_model import BlockModel
from dv.model.mns_model import constants as c
from dv.model.traffic import frame_for, random_size, tenant_set
from dv.model.test_model import TENANT_IMAGE

FRAME_GAP = 40


def frames(count: int, seed: int):
    """Frames of the tenant set with their beat cycles, built before the clock starts."""
    generator = random.Random(seed)
    tenants = tenant_set(1)
    built, cycle = [], 100
    for _ in range(count):
        tenant = generator.choice(tenants)
        frame = frame_for(tenant, generator, random_size(generator), hit=generator.random() < 0.85)
        beats = list(range(cycle, cycle + -(-len(frame) // c.WORD_BYTES)))
        cycle = beats[-1] + FRAME_GAP
        built.append((frame, beats))
    return built


def run(traffic, launch: bool):
    """CPU seconds of one pass and a digest of every outcome and the release 1.0 counters."""
    model = BlockModel(instant_egress=True)
    model.load_image(TENANT_IMAGE)
    outcomes = []
    start = time.process_time()
    for frame, beats in traffic:
        outcome = model.receive(frame, False, beats=beats)
        if launch and outcome.packet is not None:
            model.launch(outcome.module, beats[-1] + c.ENQUEUE_DELAY + 4)
        outcomes.append((outcome.module, outcome.reason, outcome.sent))
    model.drain()
    elapsed = time.process_time() - start
    counters = [row[: c.N_COUNTERS] for row in model.counters]
    digest = hashlib.sha256(repr((outcomes, counters)).encode()).hexdigest()[:16]
    return elapsed, digest


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=20000)
    parser.add_argument("--runs", type=int, default=5)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--launch", action="store_true", help="launch every packet at egress, every enable clear")
    arguments = parser.parse_args()

    traffic = frames(arguments.frames, arguments.seed)
    print(f"{len(traffic)} frames built", flush=True)
    times, digests = [], set()
    for number in range(arguments.runs):
        elapsed, digest = run(traffic, arguments.launch)
        times.append(elapsed)
        digests.add(digest)
        print(f"run {number}: {elapsed:.2f} s CPU, digest {digest}", flush=True)
    print(f"best {min(times):.2f} s, median {statistics.median(times):.2f} s CPU over {len(times)} runs")
    if len(digests) != 1:
        raise SystemExit(f"runs gave different outcomes: {sorted(digests)}")


if __name__ == "__main__":
    main()
