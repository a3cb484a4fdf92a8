Known issues
============

Each entry names a missed target, a missing piece or a known weakness, with
its reason. ``make test`` runs every test and counts a failing one listed
in ``dv/known_failures.txt`` without failing the build.

Missed targets and sign-off
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - 360 MHz in the slow corner
     - Missed after two attempts. ``make synth`` meets 2.78 ns only by the
       synthesis tool's own estimate of the layout (36 ps to spare); with
       ideal clocks and wires by fan-out, before repair, the worst setup
       slack is -349 ps (best figure of the two attempts: -334 ps). The
       worst paths are the ALU in E2, the FP lanes' E2 and E3 stages, the
       operand bypass into the multipliers in E1, and the E1 memory request
       path from the address-unit bypass. The full core has not been laid
       out. The figures are in the README of the ``syn`` folder.
   * - ``make pnr``
     - Runs unit by unit. The decode, commit and data-memory units fail
       setup (commit also hold) in their own layouts, the debug unit fails
       equivalence because of its early reset synchronizer, and the
       compute block as a whole, the fetch unit and the core are not laid
       out. The memory depths are package constants, so the core cannot be
       built at reduced depth for a whole-core layout.
   * - netlist simulation
     - ``make gate`` fails in the testbench. Started from X and halted on
       reset, the synthesized netlist leaves reset with every control output
       known, takes its program and data through DMA and runs the 16-bit
       FIR. Every data-memory word and register read back matches the
       model. The run then fails on PSLVERR of the 134 debug reads of
       REGDATA after the final halt, where the model expects an error.
       Without the commit monitor of the RTL runs the model is never told
       that the core halted, while the netlist answers as the RTL does. A
       waveform dump of the same run shows reset registers that still hold X
       in fields masked by their valid bits: the operand-match bits of the
       address units until the first line issues, and the BTB's read
       register for ways never written. No routed netlist has been
       simulated.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - ordering models
     - Cut to finish within five minutes: a store queue of two entries,
       one DMA beat waiting at a time, one watched word, and in the
       pipeline model no partial writes and no exercise of the 8-cycle age
       rule (:doc:`ordering_model`).
   * - formal proof of the DMA slave
     - Bounded at depths 10 and 13, with bursts of at most four beats.
   * - reference model
     - It cannot see the watchpoint settings, so it accepts a WATCH fault
       reported on a matching access without checking the setting, and it
       does not model register or memory writes made by the debugger.
   * - lockstep
     - The monitor stops at the first mismatch, so later checks of a
       failing run are skipped.
   * - interrupt latency
     - Measured as the handler's first commit less the four execute
       stages, not at issue.
   * - DMA service bound at the top level
     - Seen at the ports only as a rate; the per-beat bound of three
       cycles is checked in the arbiter's unit test and proved formally.
   * - AXI errors
     - Injected only for the fixed error region, because the model must
       predict them.
   * - reset tests
     - Run on the build without the instruction cache, so a reset during a
       cache refill is not covered at the top level.
   * - decode and scoreboard tests
     - Their reference models were written by the designer of those units;
       the lockstep runs are the independent check.
   * - return stack
     - After a flush from E4 the return stack can hold the calls and
       returns of up to three discarded lines, which costs mispredicts only.
   * - loop setup
     - Some LOOP lines make the front end restart fetch at the body, about
       two cycles; a nested loop that shares its end line pays this on
       every outer pass.
   * - instruction cache
     - It has no invalidate, and a line whose refill failed is refetched on
       every access.
   * - DMA read streaming
     - Reads stream at about 0.95 beats a cycle, limited by the slave's
       six-beat read buffer.
   * - unit testbench start state
     - The unit testbenches start from zero; the top-level tests start from
       a random state. In a unit testbench whose reset is low from time 0,
       the simulator sees no falling edge of the reset, so flip-flops keep
       their random start values until the first clock edge and some
       assertions fire there.
   * - coverage figure
     - Verilator can leave points inside functions at zero even when the
       code ran, and does not instrument package functions, so the figure
       is a lower bound that leaves those functions out.
   * - mutant table
     - The first shares of the table were drawn and run before the table
       was first committed.
