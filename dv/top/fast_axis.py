"""AXI4-Stream drivers that handle a beat at a time"""

from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamFrame, AxiStreamSink, AxiStreamSource


def reader(handle):
    """A function that returns the value of a signal as an int.

    handle.value wraps every read in a Logic or LogicArray object, which
    costs several times the read itself in a monitor that samples every
    cycle. The simulator object is read directly instead. Verilator has two
    states, so the bit string holds only 0 and 1.
    """
    read_string = handle._handle.get_signal_val_binstr
    return lambda: int(read_string(), 2)


class BeatAxiStreamSource(AxiStreamSource):
    """AxiStreamSource that builds each beat from a slice of the frame.

    The stock driver assembles tdata byte lane by byte lane, which costs more
    than the simulation of the block on a 128-byte stream. Frames must carry
    one tuser value per byte, and the beat takes the tuser of its last byte as
    the stock driver does. tid and tdest are not driven.
    """

    async def _run(self):
        frame = None
        offset = 0
        self.active = False
        lanes = self.byte_lanes
        has_tuser = hasattr(self.bus, "tuser")
        tready, tvalid = reader(self.bus.tready), reader(self.bus.tvalid)
        clock_edge_event = RisingEdge(self.clock)

        while True:
            await clock_edge_event
            tready_sample = tready()
            tvalid_sample = tvalid()

            if (tready_sample and tvalid_sample) or not tvalid_sample:
                if not frame and not self.queue.empty():
                    frame = self.queue.get_nowait()
                    self.dequeue_event.set()
                    self.queue_occupancy_bytes -= len(frame)
                    self.queue_occupancy_frames -= 1
                    self.current_frame = frame
                    frame.sim_time_start = get_sim_time()
                    frame.sim_time_end = None
                    offset = 0
                    self.active = True

                if frame and not self.pause:
                    data = bytes(frame.tdata[offset : offset + lanes])
                    end = offset + len(data)
                    last = end >= len(frame.tdata)
                    self.bus.tdata.value = int.from_bytes(data, "little")
                    self.bus.tkeep.value = (1 << len(data)) - 1
                    if has_tuser:
                        self.bus.tuser.value = frame.tuser[end - 1] if isinstance(frame.tuser, list) else int(frame.tuser or 0)
                    self.bus.tlast.value = int(last)
                    self.bus.tvalid.value = 1
                    offset = end
                    if last:
                        frame.sim_time_end = get_sim_time()
                        frame.handle_tx_complete()
                        frame = None
                        self.current_frame = None
                else:
                    self.bus.tvalid.value = 0
                    self.bus.tlast.value = 0
                    self.active = bool(frame)
                    if not frame and self.queue.empty():
                        self.idle_event.set()
                        self.active_event.clear()
                        await self.active_event.wait()


class BeatAxiStreamSink(AxiStreamSink):
    """AxiStreamSink that reads each signal once per beat.

    The stock sink converts tdata once per byte lane. A received frame holds
    its bytes and one tdest value per beat.
    """

    # Drop a held frame without tlast when a beat with the start bit arrives
    discard_on_start = False

    def __init__(self, *args, **kwargs):
        # Beats of each frame dropped that way
        self.discarded = []
        super().__init__(*args, **kwargs)

    async def _run(self):
        frame = None
        self.active = False
        lanes = self.byte_lanes
        full_keep = (1 << lanes) - 1
        tready, tvalid, tkeep, tdata, tdest, tlast = (
            reader(getattr(self.bus, name)) for name in ("tready", "tvalid", "tkeep", "tdata", "tdest", "tlast")
        )
        tuser = reader(self.bus.tuser) if self.discard_on_start else None
        ready_level = None
        clock_edge_event = RisingEdge(self.clock)
        wake_event = self.wake_event.wait()

        while True:
            pause_sample = bool(self.pause)
            await clock_edge_event
            tready_sample = tready()
            tvalid_sample = tvalid()

            if tready_sample and tvalid_sample:
                if frame is not None and tuser is not None and tuser() & 1:
                    self.discarded.append(len(frame.tdest))
                    frame = None
                if frame is None:
                    frame = AxiStreamFrame(bytearray(), [], [], [], [])
                    frame.sim_time_start = get_sim_time()
                    self.active = True
                keep = tkeep()
                data = tdata().to_bytes(lanes, "little")
                if keep == full_keep:
                    frame.tdata.extend(data)
                else:
                    frame.tdata.extend(data[lane] for lane in range(lanes) if keep >> lane & 1)
                frame.tdest.append(tdest())
                if tlast():
                    frame.sim_time_end = get_sim_time()
                    self.queue_occupancy_bytes += len(frame)
                    self.queue_occupancy_frames += 1
                    self.queue.put_nowait(frame)
                    self.active_event.set()
                    frame = None
            else:
                self.active = frame is not None

            # Write tready only when it changes. Each write makes the simulator
            # evaluate the whole design once more in this time step.
            paused = self.full() or pause_sample
            if ready_level != (not paused):
                ready_level = not paused
                self.bus.tready.value = ready_level
            if (not tvalid_sample or paused) and (pause_sample == bool(self.pause)):
                self.wake_event.clear()
                await wake_event


class StartBitSink(BeatAxiStreamSink):
    """A receiver that was not reset with the block, which discards a packet cut by the reset at the next start beat."""

    discard_on_start = True
