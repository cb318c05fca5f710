"""Scoreboard of the NIC top-level testbench"""

import random

from dv.model.image import ImageBuilder
from dv.model.mns_model import BlockModel
from dv.model.programs import PassThrough, build_image
from dv.model.traffic import stats_frame
from dv.top.top_env import Scoreboard

MODULES = (5, 9)


def loaded_board():
    """A scoreboard with three frames expected from each of two pass-through modules."""
    builder = ImageBuilder()
    for module in MODULES:
        builder.vlan_map(100 + module, module)
        builder.module_enable(module)
    build_image([PassThrough(module, module % 8) for module in MODULES], builder)
    model = BlockModel(instant_egress=True)
    model.apply_records(builder.records)
    errors = []
    board = Scoreboard(model, errors.append)
    generator = random.Random(3)
    frames = {module: [] for module in MODULES}
    for index in range(3):
        for module in MODULES:
            frame = stats_frame(100 + module, 0, index, generator.getrandbits(32), 64 + index)
            assert model.receive(frame).reason is None
            frames[module].append(frame)
    return board, frames, errors


def test_in_order_passes_and_modules_interleave_freely():
    board, frames, errors = loaded_board()
    for frame in frames[9]:
        board.check(9, frame)
    for frame in frames[5]:
        board.check(5, frame)
    print(f"{len(board.checked)} packets checked, errors {errors}")
    assert not errors
    assert not board.missing()


def test_duplicate_fails():
    board, frames, errors = loaded_board()
    board.check(5, frames[5][0])
    board.check(5, frames[5][0])
    print(f"errors {errors}")
    assert errors and "twice" in errors[0]

    # A duplicate after the last expected packet fails as well
    board, frames, errors = loaded_board()
    for frame in [*frames[5], frames[5][2]]:
        board.check(5, frame)
    assert errors == ["module 5 sent frame 4 twice"]


def test_reordered_fails():
    board, frames, errors = loaded_board()
    board.check(5, frames[5][1])
    board.check(5, frames[5][0])
    print(f"errors {errors}")
    assert errors and "out of order or lost" in errors[0]


def test_lost_fails():
    board, frames, errors = loaded_board()
    board.check(5, frames[5][0])
    board.check(5, frames[5][2])
    assert errors and "out of order or lost" in errors[0]

    # A packet that never leaves stays missing, which the drain reports
    board, frames, errors = loaded_board()
    board.check(5, frames[5][0])
    board.check(5, frames[5][1])
    assert not errors
    assert board.missing() == {5: 1, 9: 3}


def test_changed_byte_and_unknown_queue_fail():
    board, frames, errors = loaded_board()
    changed = bytearray(frames[9][0])
    changed[50] ^= 1
    board.check(9, bytes(changed))
    board.check(40, frames[9][1])
    print(f"errors {errors}")
    assert len(errors) == 2
    assert "first difference at byte 50" in errors[0]
    assert "tdest 40" in errors[1]
