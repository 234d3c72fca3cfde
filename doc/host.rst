Host interface
==============

The host interface (``sfu_host``) is the block's only connection to
software. It holds the APB4 register file and the code, turns register
writes into requests for the other units, collects their results in the
result FIFO, drives ``irq``, and streams the CIR of each frame on the
AXI4-Stream port. The register map itself is in :doc:`interface`. This page
gives the timing and the rules that the map leaves open.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``sfu_host``
     - Top of the unit: wiring, and the register of ``fft_busy`` that keeps
       the engine busy for the code guard and ``STATUS[4]`` one cycle longer
   * - ``sfu_host_apb``
     - APB register file, wiring only
   * - ``sfu_host_apb_decode``
     - Transfer registers, address decode with the hit flags, error flags
       and read select of the setup phase, ``pready``, ``pslverr`` and the
       code guard
   * - ``sfu_host_apb_read``
     - Read path: images of the status registers and the AND-OR read mux
       onto ``prdata``
   * - ``sfu_host_apb_cfg``
     - Configuration registers with their byte-strobe merges and read
       images, code words
   * - ``sfu_host_apb_cmd``
     - Request pulses, command register, interrupt status and ``irq``, FIFO
       pop and overflow clear
   * - ``sfu_host_fifo``
     - Result FIFO with three push ports
   * - ``sfu_host_readout``
     - CIR readout with its skid buffer
   * - ``sfu_host_checker``
     - Bound assertions (simulation only)

APB timing
----------

The decode uses ``paddr[11:2]``, so bits 1:0 are ignored. A read returns the
register as it is in the access cycle, and a write takes effect at the clock
edge that completes the access. For example, a write of ``CTRL`` whose access
completes in cycle C drives ``cfg_rx_enable`` from cycle C + 1.

The unit registers ``paddr``, ``pwrite``, ``pwdata`` and ``pstrb`` at every
clock edge, together with the address decode of the setup phase (the
register hit flags, the error flags and the code window).
APB holds these signals from the setup phase to the end of the access
phase, so in every access cycle the registered copies are the transfer's
own, and only ``psel`` and ``penable`` are used straight from the ports.
This keeps the address decode and the merge of the write data off the
input paths, which had come within 200 ps of the clock in synthesis. It
adds no wait state. The command registers are the exception, described
below, because they load from the setup phase on.

The read side works the same way. The setup phase also registers a one-hot
read select with one bit per readable register and one per code word, and
in the access phase ``prdata`` is a flat AND-OR of those bits with the
register values. No address, counter, adder or compare lies between a
register and ``prdata``, because the output port leaves only part of the
cycle. The FIFO window reads registers too: the FIFO keeps its head entry
and its empty and full flags in registers of their own (see below).
``FE_CFG`` is read from a copy of ``cfg_dc_shift`` and ``cfg_gain``,
because the front end spreads those two over a large buffer tree.

The ``STATUS`` bits of the other units are read in the access cycle like
every register, and some of them are not registers at their source.
``tsu_tx_active`` and ``tsu_tx_pending`` come from the transmit time
compare in the TSU, and they also feed the code guard. Only ``pslverr``,
``STATUS`` and the writes of the code words and ``CODE_COMMIT`` depend on
these flags. Every other register is written with an enable that leaves the
guard out, and the error flags of the setup phase (unmapped, read-only,
guarded) are registered, so the guard meets them in the last gate or two.
Even so, ``prdata`` bits 8, 9 and 11 and ``pslverr`` keep the least margin
of the host outputs, and they cannot be registered in the host without
reading one cycle late.

A write with some strobes low keeps the other bytes of the register. Every
register merges the write data with its own value, the one a read of its
address returns, rather than with the read mux. The address decode then
drives only the write enables, which keeps it off the data path of the
registers.

``pready`` is low while the unit's reset input, the synchronized reset, is
low and in the first cycle after it rises. An access phase that falls in that first cycle gets one wait state.
A setup phase in the first cycle after reset is answered without a wait
state, because its access phase comes one cycle later.

Every request to another unit is a registered one-cycle pulse that is high
in cycle C + 1, the cycle after the completing access cycle C:

.. list-table::
   :header-rows: 1

   * - Write
     - Pulse
     - Value held with the pulse
   * - ``SOFT_RESET``
     - ``host_rx_reset``, ``host_tx_abort``, ``host_trk_clear[c]`` and the
       internal FIFO flush, one per bit written 1
     -
   * - ``CODE_COMMIT``
     - ``host_code_commit``
     - ``host_code``
   * - ``TIME_LOAD``
     - ``host_tb_load``
     - ``host_tb_load_value`` = {``TIME_LOAD_HI``, ``TIME_LOAD_LO[31:7]``}
   * - ``RX_TAG``
     - ``host_rx_tag_load``
     - ``host_rx_tag_value``
   * - ``TX_REQ``
     - ``host_tx_req``
     - ``host_tx_time``, ``host_tx_symbols``, ``host_tx_tag``

Bits 8 + c of ``SOFT_RESET`` with c at or above ``CTRL_COUNT`` are ignored.
A write that ends with ``pslverr`` issues no pulse.

The write-1-to-clear bits (``IRQ_STATUS`` and the overflow flag in
``FIFO_STATUS``) honour ``pstrb`` like the read/write registers, so a clear
needs the strobe of its byte.

Commands
--------

A write of ``RNG_HI`` or ``PREDICT_REQ`` loads the command register at the
end of its setup phase, so ``host_cmd_valid`` is high from the first access
cycle on (one cycle after the setup cycle). The access then waits with
``pready`` low until ``rng_cmd_ready`` is high. The command is taken and the
access completes in the same cycle, so a second command write simply waits
in its own access phase. The ranging unit takes at most one command every
ten cycles, so a host that writes commands faster sees wait states. The
command carries the ``RNG_CMD`` and ``RNG_RX1`` to ``RNG_RX3`` registers,
the ``RNG_HI`` value after the strobe merge, and the presentation time Tp as
it stands in the setup cycle.

Tp changes only on a write of ``PRES_TIME_HI``, which makes
{``PRES_TIME_HI``, ``PRES_TIME_LO``} the new Tp. A write of ``PRES_TIME_LO``
alone leaves Tp and every command already issued unchanged.

Code guard
----------

The guard is evaluated in the access cycle of a ``CODE`` or ``CODE_COMMIT``
write. It is the OR of ``RX_ENABLE``, ``acq_busy``, the engine busy bit
(``STATUS[4]``), ``fpd_busy``, ``fft_spectrum_busy``, ``tsu_tx_pending``,
``tsu_tx_active`` and the readout busy bit (``STATUS[7]``). ``acq_busy``
must therefore be high for a frame past detection or waiting for the
engine, and not merely while the receiver searches.

A frame passes from one source to the next, and the guard must not open
between them: at every hand-over, in acquisition, engine, detector,
timestamp unit and readout, in the spectrum run and in a TX, the next
source is high by the first cycle in which the previous one is low. Where a
unit raises its flag a cycle late, the host covers the gap. The engine busy
bit is ``fft_busy`` or a register of it, which covers the cycle in which the
engine hands the CIR to the detector with ``fft_cir_done``. The readout's
hand-over claim, part of ``STATUS[7]``, covers a frame with ``CIR_CAPTURE``
set from the detector's run to the RX result that carries its CIR. Both are
registers, so they add no logic before the last gates of ``pslverr`` and
``prdata``.

A request pulse in cycle C + 1 can be followed by another access phase in
cycle C + 2 at the earliest. Each unit must raise its busy flag in the cycle
after a ``host_code_commit`` or ``host_tx_req`` pulse, so that a code write
right behind a commit or a TX request is refused.

Interrupts
----------

Each bit of ``IRQ_STATUS`` is set at the clock edge that ends the cycle of
its event and reads as set from the next cycle on. ``irq`` follows the
status and enable registers in the same cycle.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - 0, 1, 2
     - An RX, TX or tracker result entered the FIFO. A dropped result does
       not set these bits.
   * - 3
     - A result with a nonzero status entered the FIFO.
   * - 4
     - At least one result was dropped.
   * - 5
     - A CIR packet was cut. The bit is set for the cycle of the event
       that cut it.
   * - 6
     - ``fft_spectrum_busy`` fell.

Result FIFO
-----------

The FIFO holds ``FIFO_DEPTH`` entries of 128 bits in flops. In each cycle we
first apply a flush, then a pop, then the pushes in the order RX, TX,
tracker. A result is accepted when the slots free after the flush and the
pop exceed the number of results ahead of it in that order. For example,
with one slot free and all three producers pushing, the RX result is kept
and the TX and tracker results are dropped.

A read of ``FIFO_DATA3`` pops in the cycle its access completes. The new
level shows in ``FIFO_STATUS`` from the next cycle. A full FIFO that is
popped and pushed once in one cycle stays full and drops nothing.

The pop comes from ``psel`` and ``penable`` late in the cycle, so it is
kept off the data path. The accepted results are always the first ones in
producer order, so the k-th pushing producer goes to slot W + k (W being
the write pointer) whatever the pop and the flush do. The FIFO works out
the acceptance for no pop, a pop and a flush from its registered state, and
the pop and the flush pick one of the three last. A slot takes the first,
second or third pushed result by its place after W, which is known from
registers, so the pushes reach the slots only through two shared entry
muxes and the write enables. The slot write enables take only the flush,
which is registered. A pop can let in at most one
more result, always into the slot of the head that it removes, and that
entry is written into its slot one cycle later from a register. It is then
the newest entry, so it is never read in that cycle.

The head entry, the level and the empty and full flags are registers, so a
read of ``FIFO_DATA0`` to ``FIFO_DATA3`` or ``FIFO_STATUS`` takes no pointer
mux or compare on its way to ``prdata``. The FIFO works out the next level
and flags for no pop, a pop and a flush, and the pop and the flush pick one
of them last, as for the acceptance. After a pop the head register loads the
entry behind the head, or the first result pushed in that cycle if the
popped entry was the last one. The head reads as zero while the FIFO is
empty. The slot behind the head is never the one written late, because APB
needs a setup cycle between two pops. The next head is built twice, for
a pop and for no pop, each as an AND-OR of the first pushed result (which
the slots share), the slot behind the head and the head itself. The pop,
which comes from ``psel`` late in the cycle, then only picks between the
two.

The flush is the pulse in cycle C + 1 after the ``SOFT_RESET`` write. It
empties the FIFO and clears the overflow flag, and the results pushed in
that same cycle are kept. The overflow flag follows the interrupt rule: a
drop in the cycle of a write-1 clear leaves it set.

CIR readout
-----------

An RX result with ``tsu_rx_result_cir`` high, while ``CIR_CAPTURE`` is set,
starts a packet. We sample ``fft_cir_scale`` and ``fft_cir_sat`` in that
cycle, so the engine must hold them until the RX result. The accumulator
saturation flag comes with the result itself (bit 19 of the entry) and goes
into the header as ``tdata[25]``, beside the engine's flag in
``tdata[24]``. The start goes into a one-entry slot and the packet begins
once the previous packet has left the readout's beat source. ``host_readout_busy`` is high from the cycle
after the start. Before that, from the detector's run of a frame while
``CIR_CAPTURE`` is set until the RX result that carries its CIR
(``tsu_rx_result_cir``), the readout holds a hand-over claim, which keeps
``host_readout_busy`` high so the engine cannot start the next frame over
the CIR. A receive-path reset or ``CIR_CAPTURE`` cleared ends the claim.
The error result of another frame, which can reach the result port first,
does not. An RX result that finds the slot still occupied starts no
packet. That only happens when a whole frame passes while the stream is
stalled.

The header and data beats follow :doc:`interface`. Each component is
rounded as r = (x + 128) >> 8 with an arithmetic shift, and values from
0x7FFF80 upwards saturate to 0x7FFF.

.. list-table::
   :header-rows: 1

   * - CIR component x
     - Rounded
   * - 0x7FFFFF, 0x7FFF80
     - 0x7FFF
   * - 0x7FFF7F
     - 0x7FFF
   * - 0x000080
     - 0x0001
   * - 0x00007F
     - 0x0000
   * - 0xFFFF80 (-128)
     - 0x0000
   * - 0xFFFF7F (-129)
     - 0xFFFF
   * - 0x800000
     - 0x8000

We read one group of 16 samples at a time, and only when the beat buffer is
empty and no read is in flight, so a group of eight beats takes eleven
cycles. With ``tready`` always high, a packet at N = 1,024 takes about 710
cycles, and ``host_readout_busy`` falls in the cycle after the last group
returns, nine cycles before the last beat is accepted. Beats pass through a
skid buffer, so ``tready`` reaches only the output register and the skid
register.

A packet is cut when ``fft_mem_request``, ``fft_busy``,
``fft_spectrum_busy`` or ``host_rx_reset`` is high while
``host_readout_busy`` is high. The engine starts a frame only
while ``host_readout_busy`` is low, so ``fft_busy`` cuts a packet only when
the engine took the memory in the few cycles between the detector's release
and the RX result. The CIR is then being overwritten, and the packet must
not carry it. In that cycle ``host_cir_rd_en`` is already
low, and ``host_readout_busy`` is low from the next cycle. Data in flight
and in the beat buffer is dropped. The beat on the bus, if ``tready`` holds
it, is still sent. Any later beat is replaced by the truncation beat, which
follows it directly. A packet whose header has not been sent yet still sends
its header first. A request that comes after the last group has returned
does not cut the packet, because its data is already in the readout. A
packet that starts while a request is already high, the engine is busy or
the spectrum is being computed is cut at once and consists of its header
and the truncation beat.

The spectrum computation works in place in the CIR banks and does not wait
for ``host_readout_busy``. The code guard keeps a commit out while the
readout holds the memory, so ``fft_spectrum_busy`` cuts only the packet of a
frame that had no claim, because ``CIR_CAPTURE`` was clear for a while
after its detector run. Such a packet would otherwise carry the spectrum
run's data as its CIR.

``STATUS[7]`` is high while the readout holds its hand-over claim and from
the start of a packet until its last beat is accepted, so with
``CIR_CAPTURE`` set it follows a frame from the detector's run to the last
beat of its packet with no gap at the RX result. It is one of the code
guard's sources.

Verification
------------

The unit testbench in ``dv/unit/host`` drives the unit alone with an APB
driver class, stub producers for the three result ports, a CIR memory that
answers exactly CIR_RD_LAT cycles after a read and a stream sink with random
``tready``. Its FIFO and interrupt model is written from the register map and
this page, not from the RTL, and checks every read of ``FIFO_STATUS``,
``FIFO_DATA0`` to ``FIFO_DATA3`` and ``IRQ_STATUS`` as well as ``irq`` in
every cycle. It covers reset values, read/write, write-only and
write-1-to-clear behaviour, every ``pslverr`` case, byte strobes, each code
guard source, request pulse timing, commands against a stalling ranging unit,
FIFO pushes, pops, overflow and flush with their same-cycle cases, interrupt
set against clear, full and truncated packets at random backpressure with
the header's accumulator flag checked against bit 19 of its entry, a
queued packet, a reset in mid-traffic and an access in the first cycle after
reset. The bound checker ``sfu_host_checker`` asserts the APB and
AXI4-Stream rules, the command handshake, the FIFO level bounds, the
release of the CIR memory, and the code guard across a frame's hand-overs:
in the cycle after the engine's frame run, from the end of the detector's
run of a captured frame to its RX result, from that result to the last beat
of its packet, and whenever the readout holds the memory. The testbench prints PASS or FAIL and exits
non-zero on a failure. It runs at the default build and at N = 256 with one
controller and a FIFO of four entries, also from a random initial state.

``dv/scripts/check_regs.py`` compares ``sw/sfu_regs.h`` with
``rtl/include/sfu_regs.vh`` and with the result entry fields of
``rtl/include/sfu_defs.vh`` that lie in ``FIFO_DATA0``, and fails on any
offset, field position, width or mask that differs.
