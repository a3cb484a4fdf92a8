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
     - ``make gate`` fails. Started from X and halted on reset, the
       synthesized netlist takes X into reset registers at the second clock edge
       after ``rst_ni`` is released, from registers without a reset:
       ``u_sequencer.seq_q``, ``pc_q``, ``illegal_q`` and ``fetch_err_q``,
       ``u_lsu.e4_acc_q`` and ``u_cblock_x/y.u_mac.e4_fflags_q`` into
       ``u_commit.e2_q``, then ``e3_q`` and ``e4_q``,
       ``u_fetch.u_loop_ctrl.fetch_q``, ``u_fetch.f1_pc_q``,
       ``u_imem.g_cache.u_icache.refill_req_q`` and ``u_axi.ar_valid_q``,
       which drives AR valid of the AXI master from cycle 26. Through the
       refill address the X reaches ``u_imem.dma_rsp_q`` and
       ``u_dma.u_wq.count_q`` and W ready of the DMA slave at cycle 38, and
       the first DMA write into the program TCM is never answered.
       ``u_imem.rsp_read_q`` also turns X at the same time from
       ``u_dma.port_q``, which has no reset. The same FIR boot in the RTL
       from X (tb-boot-x) fails the fetch assertions ``ReqKnown_A``,
       ``DataKnown_A``, ``OneUndo_A``, ``FetchReqKnown_A``,
       ``FetchDataKnown_A``, ``CountInRange_A`` and ``PopsAvailable_A`` from
       the fifth clock edge after the release until the core resumes, while its
       ports stay known and its results match. No routed netlist has been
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
