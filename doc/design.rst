Design overview
===============

``sfu`` is the receive and transmit timing engine of a UWB anchor. Samples
from the ADC pass through the front end into acquisition, which finds the
preamble, removes the carrier offset and folds the preamble symbols into one
coherent symbol. The correlation engine turns that symbol into a channel
impulse response (CIR) with a memory-based FFT, and the first-path detector
finds its leading edge. The timestamp unit combines the marker position, the
first-path offset and the antenna delay into an RX timestamp, and it also
launches transmissions at exact times. When the host supplies the remote
timestamps of an exchange, the ranging unit computes the time of flight and
the tracker updates that controller's filter and extrapolates its range to
the requested display time.

::

   ADC 2x(I,Q) --> FE --> ACQ ---------------> FFT --> FPD --> TSU --> RNG --> TRK
                   DC     correlator,          16      stats,  RX ts,  DS-TWR  alpha-beta,
                   gain   detect, CFO,         banks,  search  TX      divide  predictor
                   NCO    marker, delay        8 bfly  back    launch    |        |
                   time   buffer, accumulator    |               |       |        |
                                                 |               +--> DAC pulse shaper
   APB4 <--> HOST: registers, code, result FIFO, irq <------------------+--------+
                   AXI4-Stream CIR readout <---- FFT memory

Every unit runs on the one clock ``clk`` at 500 MHz, two complex samples per
cycle, with the reset ``rst_n`` released through ``sfu_reset_sync``. RAMs sit
behind the ``sfu_ram_1r1w`` and ``sfu_ram_sp`` wrappers, which hold a
behavioural model for simulation and map to the ASAP7 macros when
``SFU_ASAP7_MACROS`` is defined.

.. list-table::
   :header-rows: 1

   * - Unit
     - Prefix
     - Description
   * - Front end and timebase
     - ``sfu_fe_``
     - :doc:`fe`
   * - Acquisition
     - ``sfu_acq_``
     - :doc:`acq`
   * - Correlation engine
     - ``sfu_fft_``
     - :doc:`fft`
   * - First-path detector
     - ``sfu_fpd_``
     - :doc:`fpd`
   * - Timestamp and transmit scheduler
     - ``sfu_tsu_``
     - :doc:`tsu`
   * - Ranging arithmetic
     - ``sfu_rng_``
     - :doc:`rng`
   * - Tracker and predictor
     - ``sfu_trk_``
     - :doc:`trk`
   * - Host interface
     - ``sfu_host_``
     - :doc:`host`

The ports, registers, results and every rule that a testbench needs are in
:doc:`interface`. The review of the plan and the tests that cover its
findings are in :doc:`design_review`, and the tests themselves in
:doc:`testplan`.
