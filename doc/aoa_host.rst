Angle-of-arrival host interface
===============================

The host interface (``sfu_aoa_host``) is the angle-of-arrival block's
connection to software. It decodes APB4, holds the configuration, the table
and the code, keeps ``TAG`` and ``OFFSET``, turns command writes into request
pulses, collects the results in the result FIFO and drives ``irq``. The
register map is in :doc:`aoa_interface` and the signals to the other units
are in :doc:`aoa_design`. This page gives the structure and the timing that
the map leaves to the unit.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``sfu_aoa_host``
     - Top of the unit, wiring only
   * - ``sfu_aoa_host_apb``
     - Setup-phase decode, transfer registers, ``pready``, ``pslverr``, the
       write and read strobes and the OR of the read data
   * - ``sfu_aoa_host_regs``
     - Configuration, table, code, ``TAG``, ``OFFSET``, request pulses,
       timebase load and snapshot, interrupts
   * - ``sfu_aoa_host_fifo``
     - Result FIFO with its head register, level, flags and drop count
   * - ``sfu_aoa_host_checker``
     - Bound assertions (simulation only)

Offsets and fields are in ``sfu_aoa_regs.vh``, and the reset values and the
bit of each word in the select are in ``sfu_aoa_host.vh``. The RTL files are
listed in ``rtl/aoa/host.f`` and the checker in ``rtl/aoa/host_checkers.f``.

APB timing
----------

Every clock edge registers ``pwrite``, ``pwdata``, ``pstrb`` and a one-hot
select of the word that ``paddr`` addresses, with one bit for each named
register, FIFO window word, table entry and code word. The same edge
registers whether the address is refused (unmapped, or a write of a
read-only register) and whether it is a code write. APB holds the request
from the setup phase to the end of the access phase, so in the access phase
these registers are the transfer's own, and only ``psel`` and ``penable``
come straight from the ports.

``pready`` is a register that rises at the first clock edge after the
reset, so an access phase in that first cycle waits one cycle and every
later access takes none. ``pslverr`` is decided in the access cycle: it is
the registered refusal, or the registered code-write flag with the guard
(``cfg_rx_enable`` or ``aoa_acq_busy``). Both guard sources are registers,
so they meet the flag in the last gates before the port.

Each register module ANDs the select with its register images and ORs the
results, and ``prdata`` is the OR of the two modules' read data. No
address, counter or compare lies between a register and ``prdata``. A
write merges the strobed bytes with the register's own value, so the
address decode reaches only the write enables. Writes take effect at the
edge that completes the access, and every request (``host_rx_reset``,
``host_fifo_flush``, ``host_cal_start``, ``host_cal_abort``,
``host_tb_load``) is a registered pulse in the next cycle.

For example, a write of ``TAG`` set up in cycle C − 1 completes in cycle C.
If ``aoa_result_push`` is high in cycle C, the entry takes the old tag and
the counter takes the written value at the end of C. ``OFFSET`` works the
same way against ``aoa_cal_done``, except that the calibration's value wins.

Tag
---

The FIFO writes the tag field of every entry from ``host_tag`` in the push
cycle, so the tag of an entry is exactly the counter value that the
same-cycle rule gives, whatever the angle unit put into those bits. The
counter advances on every push, kept or dropped.

Result FIFO
-----------

The FIFO holds ``FIFO_DEPTH`` entries of 320 bits in flops. In each cycle
we first apply a flush, then a pop, then the push. The push is kept when
the FIFO is not full, when it is flushed in the same cycle, or when a pop
frees a slot in the same cycle. A push that finds no room is dropped, adds
one to the drop count (saturating at 65,535) and sets the drop interrupt.

Every push writes the slot under the write pointer, kept or not, so a slot
is written on the push and its place alone and never waits for the pop.
A dropped push finds the FIFO full, where that slot is the head's. The
head has its own register and the slot is never read again, so nothing is
lost. The head register, the level, the empty and full flags and the drop
count are registers, so the FIFO window reaches ``prdata`` through the
select alone. The head reads 0 while the FIFO is empty.

After a pop the head loads the entry behind it, or the push of the same
cycle when the popped entry was the last one, and an empty or flushed FIFO
loads the push of the cycle. The next head is picked from registers and
the push only, and the pop, which comes from ``psel`` and ``penable`` late
in the cycle, drives only the head's load enable and the last gates of the
acceptance and the level. The slot behind the head is kept as a pointer
register of its own, so no adder lies in front of that mux.

Verification
------------

The unit testbench in ``dv/aoa/unit/host`` drives the unit alone with an
APB driver class and stub producers for the result, the calibration and
the acquisition status. A model class written from the register map
predicts every read, ``pslverr``, configuration output, request pulse and
``irq``, and the monitor compares them with the unit in every cycle. The
directed tests cover reset values, random data and strobes in every RW
register, the table and the code, unmapped and read-only errors, the code
guard from ``RX_ENABLE`` and from a frame in flight (taken in the access
cycle), ``TAG`` and ``OFFSET`` against a push and a calibration in the
same cycle, FIFO order, drops and their saturation, a pop and a flush
beside a push, empty reads, interrupts set beside their clear and
accesses in the first cycles after reset. A random phase then mixes every
kind of access with random traffic on the inputs. The run fails if a
same-cycle case was never reached.

``sfu_aoa_host_checker`` asserts the APB rules, the ``pslverr`` rule from a
decode of its own, that a refused access changes no register and issues no
request, that ``STATUS`` shows the guard and the frame in flight of its
access cycle, that the code changes only at the edge after a cycle without
the guard, and the FIFO against a shadow kept from the ports: head, level,
flags and drop count in every cycle, and a drop count that only rises
between flushes. The runs named ``aoa_host_unit*`` in ``dv/tests.txt``
cover N = 256, 512 and 1,024, FIFO depths of 2, 5, 8 and 32 and a start
from random register values.

``dv/scripts/check_regs.py`` compares ``sw/sfu_aoa_regs.h`` with
``sfu_aoa_regs.vh``, and its result entry fields, status codes and states
with ``sfu_aoa.vh``.
