"""Seeds of the random-traffic tests"""

import os
import random
from pathlib import Path

from dv.model.mns_model.records import write_whole
from dv.model.traffic import TENANT_IMAGE_NAME, tenant_image, tenant_set

SEED_VARIABLE = "MNS_SEED"


def chosen_seed() -> int | None:
    """The seed given in MNS_SEED, or None when it is unset or empty."""
    text = os.environ.get(SEED_VARIABLE, "").strip()
    if not text:
        return None
    try:
        return int(text, 0)
    except ValueError:
        raise ValueError(f"{SEED_VARIABLE}={text!r} is not an integer") from None


class TrafficSeeds:
    """Tenant set, tenant image and traffic generators of one random-traffic run.

    Without MNS_SEED the run keeps the fixed seeds that CI runs. With it, the
    tenant set and its image are built from the chosen seed, and each
    generator lane draws from a stream of its own derived from that seed.
    """

    def __init__(self, tenant_seed: int, fixed_image: Path, image_dir: Path):
        self.seed = chosen_seed()
        self.fixed_image = fixed_image
        self.image_dir = image_dir
        self.tenant_seed = tenant_seed if self.seed is None else self.seed
        self.lanes: dict[int, str] = {}

    def generator(self, fixed: int, lane: int = 0) -> random.Random:
        """Generator of one traffic lane, fixed unless MNS_SEED is set."""
        if self.seed is None:
            self.lanes[lane] = str(fixed)
            return random.Random(fixed)
        self.lanes[lane] = f"'{self.seed} {lane}'"
        return random.Random(f"{self.seed} {lane}")

    def tenants(self) -> list:
        return tenant_set(self.tenant_seed)

    def image(self) -> Path:
        """The tenant image of the tenant seed, written to the build folder for a chosen seed."""
        if self.seed is None:
            return self.fixed_image
        path = self.image_dir / f"{Path(TENANT_IMAGE_NAME).stem}_seed_{self.seed}.img"
        return write_whole(path, tenant_image(self.seed))

    def describe(self) -> str:
        source = f"{SEED_VARIABLE}={self.seed}" if self.seed is not None else f"fixed, {SEED_VARIABLE} unset"
        lanes = ", ".join(f"lane {lane} {seed}" for lane, seed in sorted(self.lanes.items()))
        return f"seed {source}: tenant seed {self.tenant_seed}, generators {lanes}"

    def log(self, logger) -> None:
        logger.info("%s", self.describe())
