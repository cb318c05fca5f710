"""SECDED encoder and decoder against an extended Hamming model."""

import random

import cocotb
from cocotb.triggers import Timer

from dv.common.tb import parameter, value


def ecc_bits(data_w: int) -> int:
    """Smallest p with 2**p >= data_w + p + 1, plus the overall parity bit."""
    p = 1
    while 2**p < data_w + p + 1:
        p += 1
    return p + 1


def encode(data: int, data_w: int) -> int:
    """Code word {overall parity, Hamming check bits, data}.

    Hamming positions count from 1. Check bit j sits at position 2**j and
    covers every position with bit j set, and data bits fill the other
    positions in order.
    """
    hamming_w = ecc_bits(data_w) - 1
    positions = [p for p in range(1, data_w + hamming_w + 1) if p & (p - 1)]
    check = 0
    for data_bit, position in enumerate(positions):
        if data >> data_bit & 1:
            check ^= position
    word = data | check << data_w
    overall = bin(word).count("1") & 1
    return word | overall << (data_w + hamming_w)


class SecdedBench:
    def __init__(self, dut):
        self.dut = dut
        self.data_w = parameter("DATA_W")
        self.code_w = self.data_w + ecc_bits(self.data_w)
        self.evaluated = 0

    async def apply(self, data: int, flip: int = 0):
        self.dut.i_data.value = data
        self.dut.i_flip.value = flip
        await Timer(1, "ns")
        self.evaluated += 1
        return (
            value(self.dut.o_code),
            value(self.dut.o_data),
            value(self.dut.o_single),
            value(self.dut.o_double),
        )

    def samples(self, count: int) -> list[int]:
        ones = (1 << self.data_w) - 1
        return [0, ones, 0x5555 & ones] + [random.getrandbits(self.data_w) for _ in range(count)]


@cocotb.test()
async def zero_is_a_clean_code_word(dut):
    bench = SecdedBench(dut)
    code, data, single, double = await bench.apply(0)
    assert code == 0, f"zero data encodes to {code:#x}"
    assert (data, single, double) == (0, 0, 0)


@cocotb.test()
async def encoder_matches_model_and_clean_words_decode(dut):
    bench = SecdedBench(dut)
    for data in bench.samples(200):
        code, decoded, single, double = await bench.apply(data)
        assert code == encode(data, bench.data_w), f"code of {data:#x} is {code:#x}"
        assert decoded == data
        assert (single, double) == (0, 0)


@cocotb.test()
async def every_single_flip_is_corrected(dut):
    bench = SecdedBench(dut)
    count = 6 if bench.data_w > 256 else 24
    for data in bench.samples(count)[1:]:
        for flip_bit in range(bench.code_w):
            _, decoded, single, double = await bench.apply(data, 1 << flip_bit)
            assert decoded == data, f"data {data:#x} with bit {flip_bit} flipped decodes to {decoded:#x}"
            assert (single, double) == (1, 0), f"bit {flip_bit}: single {single}, double {double}"
    dut._log.info("%d single flips checked over %d bits", bench.evaluated, bench.code_w)


@cocotb.test()
async def double_flips_are_detected(dut):
    bench = SecdedBench(dut)
    if bench.code_w < 2:
        raise AssertionError("a code word needs two bits")
    for data in bench.samples(40):
        for _ in range(20):
            first, second = random.sample(range(bench.code_w), 2)
            _, _, single, double = await bench.apply(data, 1 << first | 1 << second)
            assert (single, double) == (0, 1), f"bits {first} and {second}: single {single}, double {double}"

    # Every pair in the check bits and next to the data boundary
    edge = list(range(max(0, bench.data_w - 4), bench.code_w))
    for first in edge:
        for second in edge:
            if first < second:
                _, _, single, double = await bench.apply(random.getrandbits(bench.data_w), 1 << first | 1 << second)
                assert (single, double) == (0, 1), f"bits {first} and {second}"
