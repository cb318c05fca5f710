"""Cycle model of the packet buffer, written from doc/buffer.rst.

The model tracks cell counts, reservations, module usage, the bank every
writer takes and the release path. It does not know which row of a bank a
free list hands out, so it learns cell numbers from the outputs that carry
them and checks only the bank.
"""

from collections import deque
from dataclasses import dataclass, field

from dv.buffer.buffer_types import (
    ADMIT_FULL,
    ADMIT_OK,
    ADMIT_QUOTA,
    ALPHA_BIAS,
    BANK_ROWS,
    CELL_BYTES,
    LONG_RESERVE_CELLS,
    MAX_HEADER_CELLS,
    MAX_PAYLOAD_CELLS,
    N_BANKS,
    N_CELLS,
    N_MODULES,
    N_READ_PORTS,
    QUOTA_ALPHA_LSB,
    QUOTA_ALPHA_W,
    QUOTA_CELLS_LSB,
    QUOTA_CELLS_W,
    RES_BUFFER_QUOTA,
    cell_bank,
)

RELEASE_QUEUE_DEPTH = 16
TRIM_RETURN_BASE = LONG_RESERVE_CELLS - MAX_HEADER_CELLS


class ModelMismatch(AssertionError):
    pass


@dataclass
class Inputs:
    """What the testbench drives in one cycle."""

    admit: tuple | None = None  # (module, cells, port)
    word: tuple | None = None  # (port, last)
    end: tuple | None = None  # (port, module, keep)
    header: dict | None = None  # release, len, module, port, bank, bridged, header_cells,
    # payload_head, payload_cells, length, chain_banks
    reads: list = field(default_factory=lambda: [None] * N_READ_PORTS)  # (cell, release, module) per port
    cfg: tuple | None = None  # (res, module, index, data, egress)


@dataclass
class Outputs:
    """What the testbench samples in the same cycle."""

    admit_result: int = 0
    read_ready: list = field(default_factory=lambda: [0] * N_READ_PORTS)
    end_head: int = 0
    end_cells: int = 0
    enq_valid: int = 0
    enq: dict = field(default_factory=dict)
    read_data_valid: list = field(default_factory=lambda: [0] * N_READ_PORTS)
    free_cells: int = 0
    reserved_cells: int = 0
    held_cells: int = 0
    module_usage: list = field(default_factory=lambda: [0] * N_MODULES)


@dataclass
class StepResult:
    """What the model tells the testbench about one cycle."""

    admit_result: int | None = None
    read_port: int | None = None
    end_chain: list | None = None
    header_banks: list | None = None
    writes: int = 0


def rank_banks(free, reader_banks):
    """Most free first, ties away from the banks of last cycle's reads, then lowest index."""
    return sorted(range(N_BANKS), key=lambda bank: (-free[bank], bank in reader_banks, bank))


class BufferModel:
    def __init__(self, n_ports):
        self.n_ports = n_ports
        self.free = [BANK_ROWS] * N_BANKS
        self.reserved = 0
        self.held = 0
        self.usage = [0] * N_MODULES
        self.quota = [N_CELLS] * N_MODULES
        self.alpha_shift = [(1 << QUOTA_ALPHA_W) - 1] * N_MODULES
        self.cycle = 0
        self.last_read_banks = set()
        self.prefer_port = 0

        # Registered stages
        self.cfg_stage = None
        self.admit_pending = None
        self.word_stage = None
        self.end_stage = None
        self.header_stage = None
        self.enq_expected = None
        self.reads_in_flight = deque([None] * 2)

        # Payload chains per port, as lists of banks
        self.half = [False] * n_ports
        self.chain = [[] for _ in range(n_ports)]
        self.finished = [deque() for _ in range(n_ports)]

        # Release path
        self.cell_queue = deque()
        self.chain_queues = (deque(), deque())
        self.prefer_end = False
        self.walk = None
        self.free_stage = None

        # Statistics
        self.writes_per_cycle = [0] * 4
        self.blocked_reads = 0
        self.queue_full_reads = 0
        self.writer_refusals = [0] * N_READ_PORTS
        self.arbitration_losses = [0] * N_READ_PORTS
        self.both_able = 0
        self.both_able_grants = []
        self.other_port_taken_on_refusal = 0
        self.reads_taken = [0] * N_READ_PORTS
        self.releases_taken = [0] * N_READ_PORTS
        self.usage_checks = 0
        self.answers = [0, 0, 0]
        self.full_boundary_hits = 0
        self.lowest_bank = BANK_ROWS

    # Admission rule
    def admission(self, module, cells):
        total_free = sum(self.free)
        if self.reserved + cells > 4 * min(self.free):
            return ADMIT_FULL
        at_boundary = self.reserved + cells == 4 * min(self.free)
        if module >= N_MODULES:
            return ADMIT_QUOTA
        demand = self.usage[module] + cells
        if demand > self.quota[module]:
            return ADMIT_QUOTA
        unreserved = total_free - self.reserved
        if (demand << ALPHA_BIAS) > (unreserved << self.alpha_shift[module]):
            return ADMIT_QUOTA
        self.full_boundary_hits += int(at_boundary)
        return ADMIT_OK

    def counts(self):
        return sum(self.free) - self.reserved, self.reserved, self.held

    def check(self, what, actual, expected):
        if actual != expected:
            raise ModelMismatch(f"cycle {self.cycle}: {what} is {actual}, model expects {expected}")

    def step(self, inputs: Inputs, outputs: Outputs) -> StepResult:
        result = StepResult()

        # Registered outputs of this cycle
        free_cells, reserved_cells, held_cells = self.counts()
        self.check("o_free_cells", outputs.free_cells, free_cells)
        self.check("o_reserved_cells", outputs.reserved_cells, reserved_cells)
        self.check("o_held_cells", outputs.held_cells, held_cells)
        if free_cells < 0:
            raise ModelMismatch(f"cycle {self.cycle}: reservations exceed the free cells")

        for module in range(N_MODULES):
            self.check(f"o_module_usage[{module}]", outputs.module_usage[module], self.usage[module])
        self.usage_checks += 1

        if self.admit_pending is not None:
            self.check("o_admit_result", outputs.admit_result, self.admit_pending)
            result.admit_result = self.admit_pending
            self.answers[self.admit_pending] += 1

        if self.enq_expected is not None:
            self.check("o_enq_valid", outputs.enq_valid, 1)
            expected = self.enq_expected
            enq = outputs.enq
            for name in ("bank", "bridged", "module_id", "port", "header_len", "payload_head", "payload_cells", "length"):
                self.check(f"o_enq.{name}", enq[name], expected[name])
            self.check("o_enq.header_cell[0] bank", cell_bank(enq["header_cell0"]), expected["banks"][0])
            if len(expected["banks"]) > 1:
                self.check("o_enq.header_cell[1] bank", cell_bank(enq["header_cell1"]), expected["banks"][1])
            else:
                self.check("o_enq.header_cell[1]", enq["header_cell1"], 0)
            result.header_banks = expected["banks"]
        else:
            self.check("o_enq_valid", outputs.enq_valid, 0)

        returning_port = self.reads_in_flight[-1][0] if self.reads_in_flight[-1] is not None else None
        for port in range(N_READ_PORTS):
            self.check(f"o_read_data_valid[{port}]", outputs.read_data_valid[port], int(returning_port == port))

        # End request registered last cycle
        end_return = None
        end_chain = None
        if self.end_stage is not None:
            port, module, keep = self.end_stage
            if self.finished[port]:
                banks = self.finished[port].popleft()
            elif keep:
                raise ModelMismatch(f"cycle {self.cycle}: launched packet on port {port} without a finished chain")
            else:
                # A cut packet ends its open chain and drops a half-built cell
                banks = self.chain[port]
                self.chain[port] = []
                self.half[port] = False
            self.check("o_end_payload_cells", outputs.end_cells, len(banks))
            if banks:
                self.check("o_end_payload_head bank", cell_bank(outputs.end_head), banks[0])
            result.end_chain = banks
            returned = TRIM_RETURN_BASE - len(banks) if keep else LONG_RESERVE_CELLS - len(banks)
            end_return = (module, returned)
            if not keep and banks:
                end_chain = (list(banks), module)

        # Writers of this cycle
        header_cells = 0
        header_return = None
        header_chain = None
        if self.header_stage is not None:
            header = self.header_stage
            if header["release"]:
                header_return = (header["module"], header["header_cells"])
                if header["payload_cells"]:
                    header_chain = (list(header["chain_banks"]), header["module"])
            else:
                header_cells = 2 if header["len"] > CELL_BYTES else 1
                if header_cells > header["header_cells"]:
                    raise ModelMismatch(f"cycle {self.cycle}: header needs more cells than reserved")
                header_return = (header["module"], header["header_cells"] - header_cells)

        payload_cell = False
        if self.word_stage is not None:
            port, last = self.word_stage
            payload_cell = (self.half[port] or last) and len(self.chain[port]) < MAX_PAYLOAD_CELLS

        order = rank_banks(self.free, self.last_read_banks)
        self.last_read_banks = {cell_bank(read[0]) for read in inputs.reads if read is not None}
        writes = header_cells + int(payload_cell)
        written = order[:writes]
        for bank in written:
            if self.free[bank] == 0:
                raise ModelMismatch(f"cycle {self.cycle}: writer finds bank {bank} empty")
        header_banks = written[:header_cells]
        payload_bank = written[header_cells] if payload_cell else None
        self.writes_per_cycle[writes] += 1
        result.writes = writes

        # Reader: a port can go unless a writer takes its bank or its release
        # finds the queue full, and the preferred port goes first
        queue_full = len(self.cell_queue) >= RELEASE_QUEUE_DEPTH
        able = [False] * N_READ_PORTS
        for port, read in enumerate(inputs.reads):
            if read is None:
                continue
            cell, release, _ = read
            on_written = cell_bank(cell) in written
            able[port] = not on_written and not (release and queue_full)
            if not able[port]:
                self.blocked_reads += 1
                self.queue_full_reads += int(release and queue_full)
                self.writer_refusals[port] += int(on_written)
        read_port = None
        if any(able):
            read_port = self.prefer_port if able[self.prefer_port] else 1 - self.prefer_port
            self.prefer_port = 1 - read_port
            self.reads_taken[read_port] += 1
            self.releases_taken[read_port] += int(inputs.reads[read_port][1])
        if all(able):
            self.both_able += 1
            self.both_able_grants.append((self.cycle, read_port))
            self.arbitration_losses[1 - read_port] += 1
        if read_port is not None and inputs.reads[1 - read_port] is not None and not able[1 - read_port]:
            self.other_port_taken_on_refusal += 1
        for port in range(N_READ_PORTS):
            self.check(f"o_read_ready[{port}]", outputs.read_ready[port], int(read_port == port))
        result.read_port = read_port

        # Admission
        admit_result = None
        if inputs.admit is not None:
            module, cells, _ = inputs.admit
            admit_result = self.admission(module, cells)

        # Release path: decide the next freed cell before this cycle's pushes
        walk_active = self.walk is not None
        walk_last = walk_active and len(self.walk[0]) == 1
        load = (not walk_active or walk_last) and (self.chain_queues[0] or self.chain_queues[1])
        load_end = bool(self.chain_queues[1]) and (self.prefer_end or not self.chain_queues[0])
        if walk_active:
            next_free = (self.walk[0].popleft(), self.walk[1])
        elif self.cell_queue:
            next_free = self.cell_queue.popleft()
        else:
            next_free = None
        if load:
            banks, module = self.chain_queues[1 if load_end else 0].popleft()
            self.walk = (deque(banks), module)
            self.prefer_end = not load_end
        elif walk_active and walk_last:
            self.walk = None

        # Apply this cycle's changes
        for bank in written:
            self.free[bank] -= 1
        self.lowest_bank = min(self.lowest_bank, min(self.free))
        self.held += writes
        self.reserved -= writes
        if self.free_stage is not None:
            bank, module = self.free_stage
            self.free[bank] += 1
            self.held -= 1
            self.usage[module] -= 1
        for returned in (end_return, header_return):
            if returned is not None:
                module, cells = returned
                self.reserved -= cells
                self.usage[module] -= cells
        if admit_result == ADMIT_OK:
            module, cells, _ = inputs.admit
            self.reserved += cells
            self.usage[module] += cells
        if self.reserved < 0 or self.held < 0 or min(self.usage) < 0:
            raise ModelMismatch(f"cycle {self.cycle}: a count went negative")
        self.free_stage = next_free

        # Pushes into the release queues
        if read_port is not None and inputs.reads[read_port][1]:
            cell, _, module = inputs.reads[read_port]
            self.cell_queue.append((cell_bank(cell), module))
        if header_chain is not None:
            self.chain_queues[0].append(header_chain)
        if end_chain is not None:
            self.chain_queues[1].append(end_chain)

        # Payload chain state
        if self.word_stage is not None:
            port, last = self.word_stage
            if payload_cell:
                self.chain[port].append(payload_bank)
            if last:
                self.finished[port].append(self.chain[port])
                self.chain[port] = []
                self.half[port] = False
            else:
                self.half[port] = not self.half[port]

        # Descriptor of this cycle's header
        self.enq_expected = None
        if self.header_stage is not None and not self.header_stage["release"]:
            header = self.header_stage
            self.enq_expected = {
                "bank": header["bank"],
                "bridged": header["bridged"],
                "module_id": header["module"],
                "port": header["port"],
                "header_len": header["len"],
                "payload_head": header["payload_head"],
                "payload_cells": header["payload_cells"],
                "length": header["len"] + max(0, header["length"] - CELL_BYTES),
                "banks": header_banks,
            }

        # Configuration applies two cycles after the bus
        if self.cfg_stage is not None:
            module, data = self.cfg_stage
            self.quota[module] = (data >> QUOTA_CELLS_LSB) & ((1 << QUOTA_CELLS_W) - 1)
            self.alpha_shift[module] = (data >> QUOTA_ALPHA_LSB) & ((1 << QUOTA_ALPHA_W) - 1)
        self.cfg_stage = None
        if inputs.cfg is not None:
            res, module, index, data, egress = inputs.cfg
            if res == RES_BUFFER_QUOTA and index == 0 and module < N_MODULES and not egress:
                self.cfg_stage = (module, data)

        # Shift the input registers
        self.admit_pending = admit_result
        self.word_stage = inputs.word
        self.end_stage = inputs.end
        self.header_stage = inputs.header
        self.reads_in_flight.rotate(1)
        self.reads_in_flight[0] = (read_port, inputs.reads[read_port]) if read_port is not None else None
        self.cycle += 1
        return result

    def idle(self):
        """Nothing in flight inside the buffer."""
        return (
            self.word_stage is None
            and self.end_stage is None
            and self.header_stage is None
            and self.enq_expected is None
            and all(read is None for read in self.reads_in_flight)
            and not self.cell_queue
            and not any(self.chain_queues)
            and self.walk is None
            and self.free_stage is None
            and self.admit_pending is None
            and self.cfg_stage is None
        )
