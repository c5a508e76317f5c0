Mutants
=======

This page describes ``make mutants``: 30 one-line faults in the RTL, each run against the
test of ``dv/tests.list`` that must catch it. The faults are **deliberate test bugs**. Each one
is planted only in a copy of the tree, never in the product, and no parameter, define or
plusarg of the design selects one. They show that the tests check the lines the faults
touch. No fault was chosen, and no design line changed, so that a test could catch it more
easily.

.. contents::
   :local:
   :depth: 1

The table
---------

``dv/mutants/mutants.tsv`` holds one row per mutant, tab separated:

- ``n``: the line's position in the draw (below);
- the RTL file;
- the class of the line, ``control`` (FSM state, valid and ready, counters, enables, credits) or
  ``datapath``;
- the old text: the drawn line, which occurs exactly once in its file. A line number is not
  stored, because edits elsewhere in the file move it;
- the new text: the line with one fault (an operator swapped, a constant changed, a term dropped,
  a condition inverted or a signal replaced);
- the killing test, a name of ``dv/tests.list``: a unit test where one reaches the line, in the
  smallest configuration that has the line (sensor-node where a test of both configurations
  exists and passes unmutated);
- a waiver: ``-``, or the reason the mutant may survive. The table may hold at most two.

The table's header records the draw commands and the checksums of the draw's files.

The draw
--------

The lines were drawn once with ``shuf``. ``dv/mutants/pool.py`` lists the candidate lines. These
are the lines of every ``.v`` file under ``rtl/``, apart from the include files, the platform
cell models (``rtl/common/asap7``) and the generated constant tables (their header names the
generator). A candidate line must carry logic: an ``if`` condition, or an assignment whose
right-hand side holds an operator once index and replication expressions are removed. This
leaves out plain renames and constant resets. Its text must also occur exactly once in its file.

``shuf`` permuted that list with a fixed random source: 2 MiB of SHA-256 digests of the string
``Fulmar-VENC mutants`` followed by a counter, so the draw can be repeated. The lines were then
taken in the shuffled order and each was classed by reading it, until each class held 15. The
six control lines drawn after the fifteenth control line were passed over, and no other line was
skipped. The class that ``pool.py`` prints, which it guesses from signal names, is only a hint.
Reading each line corrects that guess where a counter has no control-like name, or where a
datapath signal has one.

Where a drawn line is later rewritten by a change of the RTL, its row takes the line as it is
now, with the same fault: mutant 2 inverts the compare of the real-time waiting flag of
``fv_sch_start.v``, whose right-hand side now also counts open descriptor fetches
(doc/sched.rst, real-time start latency).

The run
-------

``make mutants`` runs ``dv/mutants/run_mutants.py`` (Python standard library only) at the test
runner's job count (the cores it may use, bounded by memory; ``JOBS`` sets it). A mutant whose
killing test runs on the whole encoder holds two cores and starts first. Each mutant:

1. It copies ``rtl/``, ``dv/``, ``lint/`` and ``sw/`` to ``build/mutants/<n>/``.
2. It replaces the old text with the new text in the copy. The mutant cannot be run, and counts
   as an error, when the old text occurs other than exactly once.
3. In the copy it runs ``dv/run_tests.py -j <cores> -k /dev/null -t <test>`` (one core, two for a
   whole-encoder test), with the build folder
   ``build/mutants/<n>/build/tests``, a 900 s build limit and a 1,200 s run limit. The builds
   carry no line and branch points (``FV_COVERAGE_LINE=0``: the judgement does not read
   coverage), the reference model library is built once for all copies
   (``build/mutants/_model``; the mutants change rtl/ only), and every compile goes through the
   runner's ccache (``build/ccache``), so that Verilator's runtime objects and the generated
   files of the unchanged modules are compiled once. As in ``make test``, the unit tests'
   generated C++ builds at -O0, their build being most of their time.
4. It judges the result from the runner's line and from the test's run log.

The judgement is one of these:

``KILLED``
    The test failed by its own check. The simulation printed an assertion, a mismatch or a
    watchdog message (``%Error``, ``%Fatal``, ``TEST FAILED``, ``Assertion failed``), and the
    mutated copy built.
``SURVIVED``
    The test passed. The status is ``WAIVED`` when the row gives a reason.
``NO KILL``
    The test failed with no check of its own: the runner's wall-clock time-out, or an exit
    status or last line without a failure message. A time-out is no kill. A cycle watchdog of the
    testbench is a kill, because it prints ``TEST FAILED``.
``ERROR``
    The mutant could not be run: the old text was not found exactly once, the test is unknown,
    or the mutated copy failed to build. A build failure is no kill.

The script prints one line per mutant, then the counts and the wall time. The target fails in
any of these cases:

- a mutant survives without a waiver;
- a mutant is not killed;
- a mutant cannot be run;
- the table holds more than two waivers;
- the table does not hold 30 rows, 15 of them control logic.

With ``--baseline``, the script first runs every killing test on an unmutated copy
(``build/mutants/0/``) and requires each to pass. ``make test`` already covers that check.
``-m <n>`` runs one mutant, and ``--keep`` keeps the generated C++ and objects, which are
otherwise deleted once a mutant is judged. The logs always stay.

A survivor is handled in one of two ways. It gets a stronger test, added to ``dv/tests.list``
and named in its row. Or it is proved equivalent to the original with eqy, and then carries a
waiver that gives the reason.

Results
-------

These results come from ``dv/mutants/run_mutants.py -j 2``, the command of ``make mutants``.
It ran on a clean export of the committed tree (``--src``), whose ``dv/tests.list`` had one
line added: that of ``fv_sch_regs_copy_sensor`` (below). The run took 2,344 s of wall time on
two jobs, on a shared machine with a load of about 18. Result: 29 killed, 1 waived, no survivor,
no mutant that failed to run, exit status 0.

In ``.ci/run`` on a clean clone of a later tree (``make mutants`` at the runner's job count,
eight jobs, on the same shared machine under load), the 30 mutants took 566 s of wall time:
29 killed, 1 waived, exit status 0; the longest was mutant 9, whose killing test builds the
whole encoder.

An earlier run with ``--baseline`` (3,169 s in all) ran every killing test on the unmutated
copy first, and each passed. The per-mutant lines stayed in the build folder and are not kept
in the project.

.. list-table::
   :header-rows: 1
   :widths: 5 30 11 30 24

   * - n
     - File (under rtl/)
     - Class
     - Killing test
     - Result
   * - 1
     - ``ime/fv_ime_setup.v``
     - control
     - ``fv_ime_sensor``
     - killed: mismatch (TEST FAILED)
   * - 2
     - ``sched/fv_sch_start.v``
     - control
     - ``fv_sch_cmd_sensor``
     - killed: mismatch (TEST FAILED)
   * - 3
     - ``mem/fv_mem_bucket.v``
     - datapath
     - ``fv_mem_64``
     - killed: assertion
   * - 4
     - ``refc/fv_rfc_sub.v``
     - datapath
     - ``fv_rfc_sensor``
     - killed: mismatch (TEST FAILED)
   * - 5
     - ``ec/fv_nal_seq.v``
     - control
     - ``fv_nal_sensor``
     - killed: mismatch (TEST FAILED)
   * - 6
     - ``mem/fv_mem_core.v``
     - control
     - ``fv_mem_64``
     - killed: mismatch (TEST FAILED)
   * - 7
     - ``nbr/fv_nbr_qry.v``
     - control
     - ``fv_nbr_sensor``
     - killed: assertion
   * - 8
     - ``ec/fv_nal_hdr.v``
     - control
     - ``fv_nal_sensor``
     - killed: cycle watchdog
   * - 9
     - ``sched/fv_sch_regs_copy.v``
     - datapath
     - ``fv_venc_top_desc_sensor``
     - killed: mismatch (TEST FAILED)
   * - 10
     - ``md/fv_md_i4loop.v``
     - datapath
     - ``fv_md_multicam``
     - killed: mismatch (TEST FAILED)
   * - 11
     - ``ec/fv_vlc_res.v``
     - control
     - ``fv_vlc_res``
     - killed: mismatch (TEST FAILED)
   * - 12
     - ``ec/fv_vlc_res.v``
     - control
     - ``fv_vlc_res``
     - killed: mismatch (TEST FAILED)
   * - 13
     - ``md/fv_md_out.v``
     - control
     - ``fv_md_multicam``
     - killed: assertion
   * - 14
     - ``mem/fv_mem_wr.v``
     - control
     - ``fv_mem_64``
     - killed: assertion
   * - 15
     - ``md/fv_md_rate.v``
     - datapath
     - ``fv_md_multicam``
     - killed: mismatch (TEST FAILED)
   * - 16
     - ``fme/fv_fme_win.v``
     - control
     - ``fv_fme_frac_sensor``
     - killed: mismatch (TEST FAILED)
   * - 17
     - ``refc/fv_rfc_fill.v``
     - datapath
     - ``fv_rfc_sensor``
     - killed: mismatch (TEST FAILED)
   * - 18
     - ``ec/fv_vlc_mbdec.v``
     - datapath
     - ``fv_vlc``
     - killed: mismatch (TEST FAILED)
   * - 19
     - ``tq/fv_mc_lflt.v``
     - datapath
     - ``fv_mc_sensor``
     - killed: mismatch (TEST FAILED)
   * - 20
     - ``src/fv_src_req.v``
     - control
     - ``fv_src_64``
     - killed: mismatch (TEST FAILED)
   * - 21
     - ``tq/fv_mc.v``
     - control
     - ``fv_mc_sensor``
     - killed: assertion
   * - 22
     - ``dbf/fv_dbf_mem.v``
     - control
     - ``fv_dbf_sensor``
     - survived, waived
   * - 23
     - ``md/fv_md_fin.v``
     - control
     - ``fv_md_multicam``
     - killed: mismatch (TEST FAILED)
   * - 25
     - ``tq/fv_mc_cfetch.v``
     - datapath
     - ``fv_mc_sensor``
     - killed: mismatch (TEST FAILED)
   * - 28
     - ``sched/fv_sch_regs_copy.v``
     - datapath
     - ``fv_sch_regs_copy_sensor``
     - killed: mismatch (TEST FAILED)
   * - 29
     - ``tq/fv_tq_mbdp.v``
     - datapath
     - ``fv_tq_mb``
     - killed: mismatch (TEST FAILED)
   * - 30
     - ``tq/fv_mc_chroma.v``
     - datapath
     - ``fv_mc_sensor``
     - killed: mismatch (TEST FAILED)
   * - 33
     - ``dbf/fv_dbf_line.v``
     - datapath
     - ``fv_dbf_sensor``
     - killed: mismatch (TEST FAILED)
   * - 35
     - ``fme/fv_fme_bi.v``
     - datapath
     - ``fv_fme_frac_sensor``
     - killed: mismatch (TEST FAILED)
   * - 36
     - ``dbf/fv_dbf_line.v``
     - datapath
     - ``fv_dbf_sensor``
     - killed: mismatch (TEST FAILED)

Notes on the rows:

- Mode decision (rows 10, 13, 15 and 23) runs at multi-camera. The sensor-node test
  ``fv_md_sensor`` is a known failure, so it cannot tell a kill from its own failure.
- Rows 9 and 28 sit in the core-domain register copies (``fv_sch_regs_copy``), which only the
  top level builds. Row 9 (CH_QOS inverted) is killed by ``fv_venc_top_desc_sensor``, which
  checks AxQOS of every ring burst.
- Row 28 (bit 0 of the CH_BS_BASE_LO address field flipped) survived every listed test,
  because no top-level test of the committed tree writes a bitstream. The new unit test
  ``fv_sch_regs_copy_sensor`` (``dv/unit/sched/fv_sch_regs_copy_tb.sv`` with its model
  ``fv_sch_regs_copy_model.svh``) now kills it. It compares every output of the copies at the
  sensor-node parameters, every cycle, against a model of the register map and
  doc/sched_regs.rst (applying a write in the core). It covers random writes to every copied
  register, the side effects, the write pulses, a held SOFT_RST and a reset under traffic.
  Row 28's first new text did not build: Verilator flagged a width warning on a 1-bit XOR
  operand. It was rewritten as the same bit flip at the full field width.
- Row 22 is the one waiver (reason in the table). ``fv_dbf_mem`` counts a word offered while
  its queue is full, but its only producer, ``fv_dbf``, starts a pass only with room for the
  whole pass. The bound assertion ``a_wd_room`` checks this in every deblocking run. No test of
  the unit can reach the fault, and no eqy or mcy proof was run for it.
