"""Transaction-level model of the landing buffer and output join, written from
the Landing buffer and output join section of the egress pipeline page."""

from dataclasses import dataclass, field

CELL_BYTES = 256
LANDING_SLOTS = 128
HEADER_MAX_BYTES = 320


def payload_cell_count(payload_bytes: int) -> int:
    return (payload_bytes + CELL_BYTES - 1) // CELL_BYTES


@dataclass
class LandedPacket:
    """One packet as the egress deparser hands it to the landing buffer.

    enq_header is the header as it was enqueued (header cell 0 and, past
    byte 256, header cell 1), header the egress header that lands in the slot.
    """

    module: int
    output: int
    bank: int
    enq_header: bytes
    header: bytes
    payload: bytes
    dropped: bool = False
    credit_spent: bool = False
    slot: int = 0
    header_cell1: int | None = None
    payload_cells: list = field(default_factory=list)
    serial: int = 0
    land_cycle: int = 0
    end_cycle: int | None = None
    free_cycle: int | None = None

    @property
    def enq_length(self) -> int:
        return len(self.enq_header) + len(self.payload)

    @property
    def landed_length(self) -> int:
        """Bytes the packet sends on its output."""
        return len(self.header) + self.enq_length - min(len(self.enq_header), CELL_BYTES)

    @property
    def correction(self) -> int:
        return 0 if self.dropped else self.landed_length - self.enq_length

    @property
    def credit(self) -> bool:
        return self.dropped and self.credit_spent

    @property
    def wire(self) -> bytes:
        """The slot's header, the rest of header cell 1, then the payload."""
        return self.header + self.enq_header[CELL_BYTES:] + self.payload

    def cells(self) -> list:
        first = [self.header_cell1] if self.header_cell1 is not None else []
        return first + list(self.payload_cells)


class LandingModel:
    """Slots of every output, the landing events and the order of the join."""

    def __init__(self, n_outputs: int):
        self.n_outputs = n_outputs
        self.output_slots = LANDING_SLOTS // n_outputs
        self.slots = {}
        self.reserve_ring = [0] * n_outputs
        self.send_ring = [0] * n_outputs
        self.free_ring = [0] * n_outputs
        self.free_count = [self.output_slots] * n_outputs

    def slot_number(self, output: int, ring: int) -> int:
        return output * self.output_slots + ring

    def reserve(self, output: int) -> int:
        """Reserve the next slot of an output in ring order."""
        assert self.free_count[output] > 0, f"output {output} has no free slot"
        self.free_count[output] -= 1
        slot = self.slot_number(output, self.reserve_ring[output])
        self.reserve_ring[output] = (self.reserve_ring[output] + 1) % self.output_slots
        return slot

    def land(self, packet: LandedPacket) -> tuple:
        """Land a packet in its reserved slot. Returns the land and bank events."""
        assert packet.slot not in self.slots, f"slot {packet.slot} landed twice"
        assert packet.slot // self.output_slots == packet.output
        self.slots[packet.slot] = packet
        land = (packet.output, packet.module, packet.correction, int(packet.credit))
        bank = (packet.module, packet.bank)
        return land, bank

    def next_sent(self, output: int) -> LandedPacket | None:
        """The next packet that an output sends, or None when its slot has not landed."""
        slot = self.slot_number(output, self.send_ring[output])
        packet = self.slots.get(slot)
        if packet is None:
            return None
        assert not packet.dropped, f"output {output} sent dropped packet {packet.serial}"
        self.send_ring[output] = (self.send_ring[output] + 1) % self.output_slots
        return packet

    def free(self, output: int) -> LandedPacket:
        """The packet whose slot an output frees next.

        A dropped packet is passed over by the join when its discard ends,
        which is when its slot is freed.
        """
        slot = self.slot_number(output, self.free_ring[output])
        assert slot in self.slots, f"output {output} freed slot {slot}, which holds no landed packet"
        packet = self.slots[slot]
        if packet.dropped:
            assert self.send_ring[output] == self.free_ring[output], "a dropped packet freed out of ring order"
            self.send_ring[output] = (self.send_ring[output] + 1) % self.output_slots
        else:
            assert self.send_ring[output] != self.free_ring[output], f"packet {packet.serial} freed before it was sent"
        self.free_ring[output] = (self.free_ring[output] + 1) % self.output_slots
        self.free_count[output] += 1
        return self.slots.pop(slot)

    def waiting(self) -> int:
        return len(self.slots)

