Known issues
============

This list holds every feature not yet built, every target not yet met or
measured, every check not yet run, and every weakness found by a probe or by
reasoning, each with its reason. A test that fails is run by ``make test`` and
reported as an expected failure when it is named in
``dv/known_failures.txt``; none is named there now.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Reason and effect
   * - Load-store unit
     - Not built. LD, ST and ATOM decode as illegal instructions and fault
       the context (one localparam in ``ceu_decode_info.v`` routes them so).
       The data master ``m_axi_mem_*`` is idle with its ready outputs low.
       The control block keeps SLM windows and refuses illegal ones, but no
       SLM exists, so enabling a context zeroes nothing, and FENCE never
       waits. The ordering rules are settled and model-checked (Load-store
       ordering document), and their cases wait in ``dv/tests/cases/lsu/``
       with no runner.
   * - Message unit (G variant)
     - Not built. SAMPLE and RTWRITE decode as illegal instructions, and the
       sampler and render-target ports are idle.
   * - L1 invalidation
     - With no L1, ENABLE and INVAL invalidate only the I-cache.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - State
   * - 24 bytes per cycle of unit-stride loads at 170-cycle latency
     - Not measured, because the load-store unit is not built.
   * - 333 MHz after place and route
     - Synthesis estimates of every unit and both tops meet 3.0 ns at the
       slow corner. Layout was tried for four units only: ``ceu_ctrl``,
       ``ceu_decode`` and ``ceu_simt`` routed with no DRC and met setup and
       hold at both corners; ``ceu_regfile`` routed but missed hold by
       170 ps at the slow corner and 126 ps at the fast corner, because its
       input ports drive macro pins that sit behind about 330 to 500 ps of
       clock tree. Timing its ports against a virtual clock with that latency
       cut the miss to 10.9 ps, but that is not in the constraints. These
       layout runs were made with a trial script before the layout flow was
       committed, and ``make pnr`` as a whole has not been run. The other units were not laid out.

Checks not yet run
------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Reason
   * - Line and branch coverage
     - Not run. It joins CI once every unit runs at the top level.
   * - Formal proofs in CI
     - ``make formal`` runs the compaction proof (complete), the arbiter
       wait-bound proof and the mutant equivalence proofs, outside CI, until
       every unit runs at the top level.
   * - Routed-netlist equivalence and the gate-level test of ``make pnr``
     - Not written. The PDK's RAM macros have no simulation model in the
       project yet.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Description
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
   * - Dispatch rate
     - Dispatch places one warp at a time and zero-fills one register per
       cycle, so a 256-register warp takes at least 256 cycles to launch. No
       dispatch rate is specified.
   * - Thin timing margins
     - By the synthesis estimate, ``ceu_opcoll`` has 10 ps, ``ceu_simt`` 13
       ps, ``ceu_arbiter`` 21 ps, ``ceu_ipu`` 31 ps and ``ceu_ifetch`` 45 ps.
       The APB read path of the control block is combinational.
   * - RCP accuracy margin
     - The worst RCP error sampled is 0.74 to 0.86 ulp against the 1 ulp
       bound. It was sampled, not checked over every input.
   * - Mutants M02 and M26
     - Both survive and are waived as equivalent by reasoning: M02 changes a
       default of ``push_second`` that every push overwrites and that the
       frame RAM ignores when no push occurs, and M26 changes the reset value
       of ``removed_reg``, which every launch overwrites before it is read.
       eqy runs on M02 decided every partition they reached and failed none,
       but did not finish within 15 minutes, so neither is proved. Of the
       other 28 mutants, 27 are killed by their tests and M13 is proved
       equivalent by eqy (``make formal-mutants``, also run by CI).
   * - Checks the testbench does not make
     - The issue slot that an all-disabled instruction holds for one cycle
       under SCC is not observed, nor ``NEXT_PC`` of an EXIT that ends the
       warp, nor ``EXEC`` of a faulting instruction. Disabled channels are
       checked only when later instructions read them, because the retire
       bus carries don't-care values there. A subnormal SFU result within
       the error bound is accepted rather than required to flush to zero.
   * - Memory in the reference model
     - LD, ST, ATOM and the message instructions are predicted as illegal,
       as the design decodes them now. Their semantics, SLM bounds and
       alignment are not modelled yet.
   * - Unit file lists
     - The file lists of single units (for example ``rtl/fpu/fpu.f``) are
       parts of ``rtl/common.f`` and do not build alone.
