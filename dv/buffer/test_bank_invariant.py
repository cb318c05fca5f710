"""Exhaustive check of the bank-supply invariant behind buffer admission.

State: free counts f of the four banks (0 to 8 here) and R, the cells reserved
and not yet taken. In one cycle the writers take w <= min(3, R) cells from w
different banks, admission may add a reservation r checked against the state
at the start of the cycle (R + r <= 4 * min f), and releases and returned
reservations may happen. With the counts sorted ascending and S_k the sum of
the k smallest, the invariant is

    4*S_1 >= R - 3,  4*S_2 >= 2R - 4,  4*S_3 >= 3R - 3,  S_4 >= R.
"""

import collections
import itertools

MAX_FREE = 8
REACH_MAX_FREE = 6
N_BANKS = 4
MAX_WRITES = 3


def invariant(free, reserved):
    s1, s2, s3, s4 = itertools.accumulate(sorted(free))
    return (
        4 * s1 >= reserved - 3
        and 4 * s2 >= 2 * reserved - 4
        and 4 * s3 >= 3 * reserved - 3
        and s4 >= reserved
    )


def greedy_banks(free, writes, reader):
    """Most free first, ties away from the reader's bank, then lowest index."""
    order = sorted(range(N_BANKS), key=lambda bank: (-free[bank], bank == reader, bank))
    chosen = order[:writes]
    if any(free[bank] == 0 for bank in chosen):
        return None
    return chosen


def reader_avoiding_banks(free, writes, reader):
    """Skip the reader's bank whenever another bank has a cell, even a fuller one."""
    candidates = [bank for bank in range(N_BANKS) if free[bank] > 0]
    candidates.sort(key=lambda bank: (bank == reader, -free[bank], bank))
    if len(candidates) < writes:
        return None
    return candidates[:writes]


def take(free, banks):
    after = list(free)
    for bank in banks:
        after[bank] -= 1
    return tuple(after)


def largest_admission(free, reserved):
    return max(0, 4 * min(free) - reserved)


def inductive_failures(policy):
    """States that satisfy the invariant but leave it, or that starve a writer."""
    failures = []
    readers = (None, *range(N_BANKS))
    for free in itertools.combinations_with_replacement(range(MAX_FREE + 1), N_BANKS):
        for reserved in range(sum(free) + 1):
            if not invariant(free, reserved):
                continue
            admissible = largest_admission(free, reserved)
            for reader in readers:
                for writes in range(min(MAX_WRITES, reserved) + 1):
                    banks = policy(free, writes, reader)
                    if banks is None:
                        failures.append(("no free bank", free, reserved, writes, reader))
                        continue
                    after = take(free, banks)
                    # The invariant gets harder as R grows, so the largest admission is enough
                    if not invariant(after, reserved - writes + admissible):
                        failures.append(("invariant broken", free, reserved, writes, reader))
    return failures


def reachable_failure(policy):
    """Breadth-first search from the empty buffer for a writer with no bank."""
    start = ((REACH_MAX_FREE,) * N_BANKS, 0)
    seen = {start}
    queue = collections.deque([start])
    readers = (None, *range(N_BANKS))
    while queue:
        free, reserved = queue.popleft()
        admissible = largest_admission(free, reserved)
        for reader in readers:
            for writes in range(min(MAX_WRITES, reserved) + 1):
                banks = policy(free, writes, reader)
                if banks is None:
                    return free, reserved, writes, reader, len(seen)
                after = take(free, banks)
                remaining = reserved - writes
                successors = [(after, remaining + r) for r in range(admissible + 1)]
                successors += [(after, remaining - r) for r in range(1, remaining + 1)]
                for bank in range(N_BANKS):
                    if after[bank] < REACH_MAX_FREE:
                        released = list(after)
                        released[bank] += 1
                        successors.append((tuple(released), remaining))
                for state in successors:
                    if state not in seen:
                        seen.add(state)
                        queue.append(state)
    return None, len(seen)


def test_invariant_holds_after_reset():
    print("checking the invariant on an empty buffer")
    assert invariant((MAX_FREE,) * N_BANKS, 0)
    assert invariant((2048,) * N_BANKS, 0)


def test_invariant_monotone_in_releases_and_returns():
    print("checking that releases and returned reservations keep the invariant")
    checked = 0
    for free in itertools.product(range(MAX_FREE + 1), repeat=N_BANKS):
        for reserved in range(sum(free) + 1):
            if not invariant(free, reserved):
                continue
            if reserved > 0:
                assert invariant(free, reserved - 1), (free, reserved)
            for bank in range(N_BANKS):
                if free[bank] < MAX_FREE:
                    released = list(free)
                    released[bank] += 1
                    assert invariant(tuple(released), reserved), (free, reserved, bank)
            checked += 1
    print(f"{checked} states checked")
    assert checked > 1000


def test_invariant_supplies_every_writer():
    print("checking that the invariant leaves min(3, R) banks with a free cell")
    for free in itertools.combinations_with_replacement(range(MAX_FREE + 1), N_BANKS):
        for reserved in range(sum(free) + 1):
            if invariant(free, reserved):
                banks_with_cells = sum(1 for count in free if count > 0)
                assert banks_with_cells >= min(MAX_WRITES, reserved), (free, reserved)


def test_greedy_policy_is_inductive():
    print("checking greedy bank choice over every state with free counts 0..8")
    failures = inductive_failures(greedy_banks)
    assert failures == [], failures[:5]


def test_greedy_policy_never_starves_from_reset():
    print("searching the states reachable from an empty buffer under greedy choice")
    result = reachable_failure(greedy_banks)
    assert result[0] is None, f"writer starved: {result}"
    print(f"{result[1]} reachable states, no writer starved")
    assert result[1] > 5000


def test_reader_avoiding_policy_fails():
    print("checking that avoiding the reader at the cost of the most-free rule breaks the invariant")
    failures = inductive_failures(reader_avoiding_banks)
    assert failures, "the reader-avoiding policy should not be inductive"
    print(f"{len(failures)} failing transitions, first {failures[0]}")
    result = reachable_failure(reader_avoiding_banks)
    assert result[0] is not None, "the reader-avoiding policy should starve a writer"
    print(f"writer starved in reachable state {result[:4]}")
