Known issues
============

This list holds every feature not yet built, every target not yet met or
measured, every check not yet run, and every weakness found by a probe or by
reasoning, each with its reason. A test that fails is run by ``make test`` and
reported as an expected failure when it is named in
``dv/known_failures.txt``. The one named there is listed under "Checks that
fail" below.

Checks that fail
----------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Reason
   * - ``mutant-M44``
     - The fault sets the reset value of ``has_seq_reg`` in the write table
       of ``ceu_lsu_l1`` to ones. It survives every test, and it is
       equivalent only while write responses name an outstanding write,
       which the data master ensures by dropping a response for an ID with
       nothing outstanding. An eqy proof at the L1 cannot use that
       assumption, because it cuts the write table's command inputs free, and
       it left 38 partitions undecided. No waiver is left (M02 and M26 hold
       both), so the row fails ``make mutants`` and is listed here.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - State
   * - 333 MHz after place and route
     - ``make pnr`` does not pass. The figures of each block are in the
       README (``make pnr-BLOCK``, ``make equiv-BLOCK``).
       ``ceu_arbiter``, ``ceu_sfu``, ``ceu_decode``, ``ceu_simt`` and
       ``ceu_fpu_g`` route with no violation, meet setup and hold at
       both corners and are proved equal to their RTL. ``ceu_ctrl``,
       ``ceu_issue``, ``ceu_wb``, ``ceu_lsu_agu``, ``ceu_scoreboard``,
       ``ceu_ipu``, ``ceu_lsu_coal``, ``ceu_ifetch``, ``ceu_dispatch``,
       ``ceu_lsu_axi``, ``ceu_msg`` and ``ceu_fpu_c`` route with no
       violation but miss setup on paths from input to output ports (see
       "Paths from input to output ports"). ``ceu_lsu_ret`` leaves
       router violations (see its row). ``ceu_regfile`` and
       ``ceu_lsu_l1`` miss as described in their own rows.
       ``ceu_opcoll`` and ``ceu_lsu_slm`` were not laid out for lack of
       time. Every routed netlist whose proof finished is proved equal
       to its RTL.
   * - Paths from input to output ports
     - The port budgets of ``syn/ceu.sdc`` give the sender and the receiver
       of a connection one period between them, so a path through a unit
       from an input port to an output port has no time left and must be
       registered in the RTL. By the synthesis estimate (``make
       synth-BLOCK``), these units have such paths, worst first:
       ``ceu_scoreboard`` ``head_instr`` to ``ready`` (775 ps short),
       ``ceu_ctrl`` ``s_apb_paddr`` to ``s_apb_pslverr`` and ``s_apb_prdata``
       (427 ps), ``ceu_msg`` ``ctx_state`` to ``ret_bus`` (347 ps),
       ``ceu_issue`` ``warp_map`` to ``iss_bus`` (347 ps), ``ceu_regfile``
       ``wr_bank`` to ``wr_ready`` and ``rd_gnt`` (176 ps), ``ceu_lsu_axi``
       ``rd_cmd_tag`` to ``rd_cmd_ready`` (144 ps) and ``rst_n`` to
       ``m_axi_mem_rready`` (77 ps), ``ceu_opcoll`` ``fpu_buf_free`` to
       ``fpu_feed_tag`` and ``int_buf_free`` to ``int_alloc_valid`` (121 ps),
       ``ceu_lsu_slm`` ``ctx_state`` to ``in_ready`` (139 ps), ``ceu_fpu_c``
       ``in_op`` to ``in_ready`` (98 ps), ``ceu_lsu_l1`` ``rst_n`` to
       ``req_ready`` (94 ps), ``ceu_lsu_ret`` ``rf_wr_ready`` to
       ``ret_valid`` (60 ps), ``ceu_ipu``
       ``in_op`` to ``in_ready`` (93 ps), ``ceu_lsu_agu`` ``slm_ready`` to
       ``in_ready`` and ``itab_free`` to ``slm_valid`` (64 ps), ``ceu_wb``
       ``rf_wr_ready`` to ``ret_valid`` (47 ps), ``ceu_ifetch`` ``rst_n`` to
       ``m_axi_ifetch_rready`` (44 ps), ``ceu_dispatch`` ``rst_n`` to
       ``s_dispatch_tready`` (38 ps) and ``ceu_lsu_coal`` ``rst_n`` to
       ``in_ready`` (35 ps). A ready that is gated by ``rst_n`` needs a
       registered reset term, and the APB slave a registered response.
       The same holds at the tops, where ``s_apb_paddr`` to
       ``s_apb_pslverr`` is 408 ps short (``make synth-ceu_g_top``). After
       layout these paths miss by more, for example 573 ps in ``ceu_ctrl``
       and 190 ps in ``ceu_wb`` at the slow corner (``make pnr-BLOCK``).
       ``ceu_fpu_c`` also misses by 25 ps inside, from ``sub_s3_reg`` to the
       last stage of its FP64 FMA, by the estimate.
   * - Paths over the period in the synthesis of the tops
     - ``make synth`` misses the clock at both tops. The layout estimate of
       each is set by ``s_apb_paddr`` to ``s_apb_pslverr`` (408 ps short in
       ``ceu_g_top``, 419 ps in ``ceu_c_top``). With ideal clocks and
       unbuffered nets, the 200 worst endpoints of ``ceu_g_top`` fall in four
       groups: the message unit's ``u_rsp.tag_reg`` to the enables of the
       register bank macros (-1,522 ps), the SLM's ``cur_remaining_reg`` to
       ``u_atom.next_src2_reg`` (-834 ps), the L1's ``rsp_tag_reg`` to its
       data RAM address (-822 ps) and the APB path (-804 ps). Those of
       ``ceu_c_top`` are the L1's ``rsp_tag_reg`` to its data RAM address
       (-1,117 ps), the APB path (-844 ps), the operand collector's
       ``u_feed_fpu.unit_reg`` to the FP64 ``partial_s2_reg`` and the FPU
       lanes (-747 ps) and ``u_wb_int.order_head_reg`` to the register bank
       macros (-693 ps). Unbuffered fan-out to 128 macros makes up much of the
       register bank figures. The endpoint reports of these runs held 200
       endpoints, so paths beyond them were not listed.
   * - Register file hold at its input ports
     - ``ceu_regfile`` misses hold. Its input ports drive the pins of 128
       macros through the write steering alone, and the clock tree to the
       macros is 408 to 811 ps deep, so each of about 4,700 macro pins needs
       400 to 800 ps of delay after a port that may change 50 ps after the
       edge. Two layouts were tried (``make pnr-ceu_regfile``): with a 2 um
       macro halo, hold repair after the clock tree stopped at -502 ps, and
       with an 8 um halo and a 20 ps hold margin it stopped at -480 ps after
       the clock tree and -514 ps after global routing, with about 14,000
       buffers added. Both runs were stopped before detailed routing. The
       wider halo spread the macros over more of the die and lengthened the
       clock tree. Input registers in the unit would not help alone, because
       their clock pins sit behind the same tree. A fix needs either the
       register file and the operand collector laid out as one unit, so
       that the macro inputs come from registers on the same tree, or port
       budgets that follow the clock tree of a balanced top level (a virtual
       clock for the port delays with the insertion delay of the unit),
       which is a change of the budgets and is not made here. Smaller
       trees are repaired: ``ceu_lsu_agu``, with 192 ps of clock tree, first
       stopped at the repair's buffer cap with -112 ps, and met hold once
       hold repair ran again after the clock tree without that cap
       (``syn/pnr/post_cts.tcl``). The register file was not laid out again
       with that step, because two attempts had been made.
   * - Return unit router violations
     - ``ceu_lsu_ret`` (37,403 cells, 2 macros, 6,110 port bits) routes with
       271 violations (142 metal spacing, 67 shorts, 48 end-of-line
       keep-outs), so extraction refuses the layout and it is not timed
       (``make pnr-ceu_lsu_ret``). One layout was tried. Its routed netlist
       is proved equal to its RTL.
   * - L1 router violations
     - ``ceu_lsu_l1`` (161,361 cells, 53 macros) still leaves router
       violations. With the 8 um macro halo, hold repair met hold after
       global routing (20 ps margin) where the input request drives the
       write-table macros, but global routing left an overflow of 3,856
       before its repair, and detailed routing went from 21,842 violations
       to 1,970 after six passes, falling by about 2 % a pass, when it was
       stopped for time (``make pnr-ceu_lsu_l1``). The earlier layout with a
       2 um halo ended at 2,194. Setup misses by 376 ps on ``rst_n`` to
       ``req_ready``. The pipelined and split L1 of the load-store branch
       has not been laid out.

Checks not yet run
------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Reason
   * - Line and branch coverage
     - Not run. Every unit now runs at the top level, so coverage is due in
       CI, but the coverage build of the testbench has not been written.
   * - Arbiter proof in CI
     - ``make formal`` runs the arbiter wait-bound proof outside CI, because
       it takes far longer than the CI budget. CI runs the compaction proof
       and the mutant equivalence proofs, of which the proof of M43 over the
       L1 pipeline takes about five minutes.
   * - Routed-netlist equivalence and the gate-level test of ``make pnr``
     - Each routed netlist is proved equal to its RTL with the macros as
       black boxes (``make equiv-BLOCK``), for the units that were routed:
       see the README. The proof of ``ceu_fpu_c``, with its FP64 FMA, was
       still searching after 840 s of its 1,800 s budget when these
       figures were written, and an undecided proof fails ``make pnr``. A planted gate change in the routed netlist of
       ``ceu_arbiter`` was found not equivalent. The gate-level test
       (``make gate-sim``) runs the synthesized netlist of each top, not the
       routed one, because the tops are not laid out as a whole. It checks
       the completion beats and the stored results of four warps, and that
       every control output is known after reset, but not every retired
       instruction, because the testbench's retire monitors bind to modules
       that the flat netlist no longer has.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Description
   * - Load-store throughput
     - The two load-store collector units hold each instruction for about
       4.3 cycles, which caps the load-store port at about 0.47 instructions
       per cycle, for L1 hits as for misses. Unit-stride loads reach 30.2
       bytes per cycle (``mem-bandwidth``), above the 24-byte target. A trial
       with four collector units gave 0.82 per cycle for L1 hits, but the
       architecture provides two.
   * - Share hold on the load-store port
     - To keep the context weights when the memory side is the bottleneck,
       a context that is four or more grants per unit of weight ahead of
       another active context is held off the load-store port
       (``drr-lsu``). The hold can leave the port idle for a cycle while the
       held context has ready warps, and a context with fewer than eight
       load-store instructions in flight and gaps of more than 31 cycles is
       left out of the comparison. A held warp's wait then depends on the
       lagging context's loads retiring, which the arbiter's wait-bound
       proof does not cover.
   * - Slow SLM instructions hold global ones
     - The address unit passes instructions on in order. When the SLM's
       queue is full, for example behind atomics of 16 channels on one word
       (one channel per cycle), global instructions of every context wait
       behind it. ``mem-kill-slm`` saw at most 7 reads outstanding for that
       reason.
   * - SLM zeroing holds every context
     - While an ENABLE zeroes a context's window, SLM instructions of every
       context wait, not only those of the context being enabled.
   * - Partial SLM stores
     - A store that writes part of a 4-byte bank word reads, merges and
       rewrites the word, so it takes an extra bank cycle, because the RAM
       macros have no byte mask.
   * - Message unit throughput
     - The message unit takes at most one sampler response every 14 cycles
       and holds one packet per stream, so a SAMPLE or RTWRITE that finds the
       packet of its stream still waiting on backpressure holds a load-store
       collector until the packet leaves. No top-level test runs more than
       two SAMPLEs of one warp in flight.
   * - Sampler that never answers
     - A SAMPLE whose response never comes holds its warp, and a drain of its
       context waits for it without limit. The specification makes an answer
       the sampler's duty, and there is no time-out.
   * - L1 replays
     - A load that waits for an open write or a miss entry is replayed
       through the tag stage until it can proceed, which takes pipeline
       slots from other requests.
   * - Arbiter wait bound
     - Proved by PDR only at reduced size (four warps, two contexts, weights
       2:1, charges 1 to 3) and by bounded model checking to depth 64 at two
       warps. The bound derived for full size, which the concurrent assertion
       carries, is sound but loose (57,808 cycles for a weight-1 context).
   * - Unit-test models of SIMT control and the arbiter
     - Written by the designer of the same RTL, so they are not independent.
       The top-level ISA model, which also checks every control instruction,
       was written from the specification by a verifier who did not read
       the RTL.
   * - Dispatch places one warp at a time
     - Dispatch builds one warp at a time. Its zero fill now writes one
       register per bank and cycle, and a warp launches within the bound of
       the interface document (``launch-time``), but workgroups of many
       large warps still launch one warp after another.
   * - Thin timing margins
     - By the synthesis estimate, ``ceu_lsu_slm`` has 8 ps, ``ceu_opcoll``
       10 ps, ``ceu_simt`` 13 ps, ``ceu_lsu_axi`` 16 ps, ``ceu_msg`` 17 ps,
       ``ceu_lsu_l1`` 20 ps, ``ceu_arbiter`` 21 ps, ``ceu_lsu`` 38 ps and
       ``ceu_c_top`` 50 ps.
       With ideal clocks and unbuffered nets ``ceu_lsu_l1`` is 905 ps short on
       the path from its response register through the miss table to the
       data RAM address, and ``ceu_g_top`` 811 ps on a path from the message
       unit to a register bank, which no unit-by-unit layout times.
   * - RCP accuracy margin
     - The worst RCP error sampled is 0.74 to 0.86 ulp against the 1 ulp
       bound. It was sampled, not checked over every input.
   * - Mutants M02 and M26
     - Both survive and are waived as equivalent by reasoning: M02 changes a
       default of ``push_second`` that every push overwrites and that the
       frame RAM ignores when no push occurs, and M26 changes the reset value
       of ``removed_reg``, which every launch overwrites before it is read.
       eqy runs on M02 decided every partition they reached and failed none,
       but did not finish within 15 minutes, so neither is proved.
   * - Memory checks of the testbench
     - A load is checked byte by byte against the values each byte may hold,
       so a load that mixes bytes of two other warps' writes to one word is
       accepted. The word of an atomic that is dropped without returning its
       old value is left unchecked.
   * - Kill-done and the load-store unit
     - A planted fault that drops the load-store unit's busy term from
       kill-done survives ``mem-kill-slm``, because live warps of the
       context hide it except in the short gap while the unrequested half of
       a region read is still arriving.
   * - Cases run at the load-store unit's ports
     - The ``same-cycle tag`` and ``same-cycle lookup`` steps of the ordering
       cases cannot be placed from the ports, so each such case is run 16
       times with the read response moved over 16 consecutive cycles. A step
       waits up to 64 cycles for its transaction before it is deferred.
   * - Unit file lists
     - The file lists of single units (for example ``rtl/fpu/fpu.f``) are
       parts of ``rtl/common.f`` and do not build alone.
