Planted faults
==============

We check that the unit tests find real bugs by planting one-line faults
(mutants) in a copy of the RTL and running the owning unit test against each
copy. These faults are deliberate bugs for testing the tests, and they never
reach the product's RTL. A mutant is killed when its testbench reports an error, which includes a
failed check, a failed assertion and the cycle watchdog. A mutant that does not
build or that runs into the wall-clock limit counts as neither killed nor
survived. The product never carries a switch for these faults.

The scripts are in ``dv/mutants/``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``draw.py``
     - lists the candidate lines, tags them, draws lines and writes new rows
   * - ``mutants.tsv``
     - the table of drawn mutants
   * - ``run.py``
     - applies each mutant to a copy of the repository and runs its test
   * - ``in_ci.txt``
     - the units whose own tests pass, one per line
   * - ``waivers.txt``
     - survivors that no test can kill, with the reason
   * - ``vectors.py``
     - stands in for Python in the copies and shares each test's vectors
   * - ``mutants.mk``
     - the ``make mutants`` target

Drawing
-------

The draw script reads every ``.sv`` file in ``rtl/common``, ``rtl/ingress``,
``rtl/sync``, ``rtl/fft``, ``rtl/symbuf``, ``rtl/estim``, ``rtl/mmse``,
``rtl/backend``, ``rtl/ctrl`` and ``rtl/track``. Packages (``*_pkg.sv``) and
the macro models are left out. Within a file it skips comments, blank
lines, module headers and their ports, declarations without an assignment,
parameters, parameter overrides, loop headers, ``if`` lines that test
parameters only, case headers, lone ``begin``, ``end`` and ``else`` lines,
and everything between
```ifndef SYNTHESIS`` and ```endif`` (the assertions).

A line is a control line when it names a valid, ready, state, count, flag,
first, last, busy, abort, bank, pause, start, done, full, empty, level,
pointer, enable or reset signal, or when it sits inside a case on a state.
Every other line is a data line. Note that the rule goes by name only, so a
data function such as ``level_q8`` counts as control.

Each candidate line gets the first operator of this list that applies to it
outside square brackets and after any case label:

.. list-table::
   :header-rows: 1

   * - Order
     - Operator
     - Example
   * - 1 to 6
     - ``==`` to ``!=``, ``!=`` to ``==``, ``<`` to ``<=``, comparison ``<=``
       to ``<``, ``>`` to ``>=``, ``>=`` to ``>``
     - ``if (b < a)`` becomes ``if (b <= a)``
   * - 7 to 12
     - ``+`` to ``-``, ``-`` to ``+``, ``&&`` to ``||``, ``||`` to ``&&``,
       ``&`` to ``|``, ``|`` to ``&``
     - ``a + b`` becomes ``a - b``
   * - 13 to 16
     - ``1'b1`` to ``1'b0`` and back, ``'1`` to ``'0`` and back
     - ``done_nxt = 1'b1`` becomes ``done_nxt = 1'b0``
   * - 17 and 18
     - ``!x`` to ``x``, ``~x`` to ``x``
     - ``if (!i_rst_n)`` becomes ``if (i_rst_n)``
   * - 19
     - first decimal constant plus one
     - ``5'd9`` becomes ``5'd10``
   * - 20
     - a nonblocking assignment keeps the held value
     - ``next_r <= i_desc`` becomes ``next_r <= next_r``

Lines where nothing applies are no candidates. Each line belongs to the unit
test whose testbench instantiates the line's module nearest its top, found by
following the instances from the testbench through the test's file list. For
example ``ane_fifo.sv`` belongs to ``common_fifo`` and ``ane_herm_inv.sv`` to
``inverter``, although both are also used by larger tests.

The candidates are sorted by file and line and shuffled with GNU ``shuf``
seeded by ``yes 1``. Walking the shuffled list, we take the first 15 control
and the first 15 data lines, at most ``ceil(15 / units)`` of each kind from any
one unit, so the draw is spread over all units. With the 17 units present at
the first draw, every unit gave at most one line of each kind.

A draw can be limited to the lines that changed since a given commit. With
``--since COMMIT`` the script asks ``git diff --unified=0 COMMIT`` for each
file and keeps only the candidates on added or changed lines. Everything else
(the operators, the kinds, the shuffle and the spread over the units) stays
the same.

``yes N`` is a poor random source for ``shuf``. Its bytes repeat every
two, so the shuffle deals the sorted list out in nearly the same interleave for
every seed, and the lines at the end of the sorted order are never reached
while the early files still have lines left. With ``--source sha256`` the
script feeds ``shuf`` a stream of SHA-256 blocks of the seed and a counter
instead, which is just as reproducible. The default stays ``yes``, so the
earlier draw commands below still give their rows.

Two more options narrow the pool when every changed file must give its own
rows. ``--files`` keeps only the named RTL files, and ``--match`` keeps only
the lines whose text matches a regular expression. The operators, the kinds,
the shuffle and the spread over the units stay as before.

The table is drawn once and committed before any run. Later draws only append
rows (``draw.py --units NEW --control K --data K``) and never touch the lines
already in the table. A row leaves the table only when it does not build or
when its line is gone, and then a replacement of the same kind from the same
unit is drawn (``draw.py --drop ID --units UNIT --control 1 --data 0``).

Table
-----

``mutants.tsv`` has one row per mutant, with tab-separated columns.

.. list-table::
   :header-rows: 1

   * - Column
     - Meaning
   * - ``id``
     - row number, never reused
   * - ``unit``
     - unit test that owns the file (``dv/unit/<unit>``)
   * - ``file``, ``line``
     - place of the fault when it was drawn
   * - ``kind``
     - ``control`` or ``data``
   * - ``operator``
     - the operator that was applied
   * - ``old``, ``new``
     - the whole line without indentation, before and after
   * - ``test``
     - make target that must kill the mutant

Running
-------

``make mutants`` runs every row whose unit is listed in ``in_ci.txt``. For each
row the runner copies ``rtl``, ``dv``, ``tools`` and the ``Makefile`` to
``build/mutants/<id>/``, checks that the line still holds the old text,
replaces it and runs the row's test in the copy. When an edit above the line
has moved it, the runner uses the one line that holds the old text and notes
the move. If no line or more than one line holds it, the row reports
``line gone``. The logs are kept as ``build/mutants/<id>.log`` and
``<id>.unit.log``, and the results as ``build/mutants/results.tsv``, with the
wall time and the CPU time of each row.

A kill needs only one error, so the runner sets ``STOP_AT_FIRST_ERROR=1`` and
every simulation of the test ends at its first error. The vector generators
read no RTL, so a fault cannot change their output. The runner therefore
passes ``vectors.py`` as the test's Python, which runs each generator once per
argument list and run of the runner and hands a copy of its folder and output
to every later row of the same test. The runner starts one row of every test
before the second row of any, so that no job waits for vectors that another
job is still making.

The runner prints a table and the counts, and it fails when a mutant of a unit
in CI survives without a waiver or runs past the wall-clock limit, because a
time-out is no kill. At most two waivers are allowed. The make variables
``MUTANT_JOBS`` (default ``JOBS``) and ``MUTANT_TIMEOUT`` (default 900
seconds per mutant, room for a loaded two-core machine) set the parallel runs
and the wall-clock limit, and ``MUTANT_IDS`` limits the run to the listed
rows (``make mutants MUTANT_IDS="52 53"``). When edits leave the old text on
several lines, the row's line number is moved to the line that holds the
original statement, so row 2 names line 459. A row whose line has moved is given its new line number,
so the table always points at the line that the runner changes. A single run
of all 30 mutants took about 35 seconds with four jobs, and 76 seconds with
three jobs on a loaded machine after the two-lane change.

Results
-------

The first 30 rows were drawn over all 17 unit tests, whose own tests passed at
the time. The first run left four survivors, one of them waived, and the sync,
framer and sequencer tests then gained the checks described under Survivors.
``make mutants MUTANT_JOBS=4`` after those checks gave 29 killed and the one
waived survivor. No mutant failed to build or ran into the limit. Rows 16 and
24 had moved by one and three lines after later edits of their files. The
symbol buffer drew no line in this draw.

The fine-timing unit was later rewritten and row 16's line disappeared, so
row 16 left the table. A second draw (``draw.py --drop 16 --units sync
--control 0 --data 1 --seed 2``) added row 31 in the same unit. It was
committed before it ran, and ``run.py --ids 31`` killed it.

The two-lane training path then changed the ingress buffer, feeder, FFT,
symbol buffer, estimator and weight store, and timing fixes followed.
Seventeen rows had moved, by up to 52 lines, and they now name their new
lines. Two lines were gone. Row 14 reset ``last_valid_r``, the flag of the
ingress read's last-word register, which the buffer of two halves no longer
has. Row 18's statement in the estimator now reads ``hsum_tone_r <=
tone_s3_r``, so its old text stands on no line. Rows 14 and 18 left the table,
and a third draw replaced each with a line of the same unit and kind
(``draw.py --drop 14 --units ingress --control 1 --data 0 --seed 3`` gave row
32, and ``draw.py --drop 18 --units chest --control 0 --data 1 --seed 3`` gave
row 33). Both rows were in the table before they ran. The table below is from
``make mutants MUTANT_JOBS=3`` after these changes, which killed 29 mutants,
the new rows included, and left the waived row 27. No mutant failed to build
or ran into the limit.

The midamble feature then added and changed many lines in the sequencer,
symbol buffer, estimator, weight store and the new H store. A fourth draw
took six rows from those lines only, three control and three data, over the
unit tests of these blocks:

.. code-block:: sh

   dv/mutants/draw.py --units sequencer symbuf chest mmse hstore \
       --since 76c857f --control 3 --data 3 --seed 4

Commit ``76c857f`` is the release 1.0 state that the midamble branch started
from, so the pool also holds the few lines of these units that release 1.0.1
changed. The pool had 57 sequencer, 60 estimator, 16 weight-store and
weight-former, 13 H-store and 11 symbol-buffer lines. With five units and
three rows of each kind, every unit could give one line of each kind, and the
shuffle picked the sequencer, estimator and H store for both kinds. Rows 34 to
39 were committed with the script change before they ran. The H store test,
which passed on its own, joined ``in_ci.txt`` at the same time.

``run.py --ids 34 35 36 37 38 39`` killed rows 34, 35, 36 and 38 and left 37
and 39. Row 35 was caught by the MIMO estimator's assertion on the symbol
order of a group, and row 38 by the derotator's assertion that its rotators
stay in step. Rows 34 and 36 failed checks of their testbenches. Row 39 is now
killed by a stronger H store check, and row 37 is the second waiver, as
described under Survivors. The rerun with both changes gave five killed and
the waived row 37, with no build error or time-out. Each mutant took under a
minute.

Release 1.0.1 and the midamble merge moved rows 1, 3, 5, 10, 11, 21 and 23
by 16 to 39 lines, and they now name their new lines. Row 1's register was
renamed from ``mimo_sigma2_ready_r`` to ``sigma2_ready_r`` when the
midamble pass came in. Its statement is otherwise the same line, so the row
keeps it under the new name. No line was gone. ``make mutants JOBS=2`` on
commit ``9177147`` then killed 34 mutants and left the waived rows 27 and
37, with no build error or time-out. It took 177 seconds on two cores of
the loaded machine.

The channel update then added the updater in ``rtl/track`` and new lines
in the symbol buffer's reader, the pilot tracker's data pass, the H
store's write-back, the weight store, the TRACK register and counters of
the CSR and the sequencer's per-PPDU latch. A fifth draw took eight rows
from the lines added or changed since commit ``61f46dd``, the state the
update started from, four control and four data, over the unit tests of
these blocks:

.. code-block:: sh

   dv/mutants/draw.py --since 61f46dd --units chan_update symbuf tracker \
       hstore mmse csr sequencer --control 4 --data 4 --seed 5 --source sha256

The pool had 108 updater lines, 33 symbol-buffer, 19 tracker, 7 H-store,
5 sequencer and 4 CSR lines. The MMSE test gave none, because the weight
store's new lines all sit in its assertions. The lane multiplexer and the
refresh loop are instantiated by no unit testbench, so the draw gives
their lines to no unit. With six units in the pool, each could give one
line of each kind, and the shuffle picked the updater, symbol buffer, H
store and tracker for both kinds. A first try of this draw with ``yes 5``
as the source took no updater line at all, because the updater's file
sorts last (see Drawing). That table was neither committed nor run. Rows
40 to 47 were committed with the script change before they ran, and the
updater's test, which passed on its own, joined ``in_ci.txt`` at the same
time.

``run.py --ids 40 41 42 43 44 45 46 47`` killed six rows and left rows 45
and 47. Row 40 failed the updater test's compare of the new H with the
model, and row 44 fired the updater's assertion that a tone meets the bins
of its own symbol. Row 41 stalled the symbol buffer's update test until its
watchdog ended it. Row 42 fired the H store's assertions against a read
under a write. Row 43 fired the tracker's assertion on the tone steps, and
row 46 failed the tracker test's compare of the tags of the data pass.
Rows 45 and 47 are now killed by new checks, as described under
Survivors, and ``run.py --ids 45 47`` killed both. No row failed to build,
ran into the limit or lost its line.

The channel update also moved rows 10 and 23 in the CSR by 27 and 18
lines and row 37 in the sequencer by one, and they now name their new
lines. Ten rows moved again with the tracking commits and the named
widths, and the table names their new lines. The results in the table
below are from ``.ci/run`` on two cores on commit ``82bf9b7``, whose
``make mutants`` killed 42 mutants and left the waived rows 27 and 37, with
no build error or time-out. The phase took 89 s and 166 s of CPU time.

When the tags left the updater's bin delay line for a simulation-only copy,
rows 40 and 44 moved up by ten lines. ``run.py --ids 40 44`` killed both
again, row 40 at the testbench's compare of the new H with the model and
row 44 at the join assertion, which now reads the copy.

Release 1.0.4 changed fine timing's confirmation (the level test, the ratio
band and the floor test of 2 F) and gave the packet detector an output for
the power sum of the detecting sample. A sixth draw took four rows from the
lines added or changed since commit ``4cd6e81``, release 1.0.3, two control
and two data:

.. code-block:: sh

   dv/mutants/draw.py --since 4cd6e81 --units sync fine_timing --control 2 \
       --data 2 --seed 6 --source sha256

The fine-timing unit test instantiates ``ane_fine_timing`` at its top, so
the lines of ``ane_fine_timing.sv`` and ``ane_fine_energy.sv`` belong to it
and not to the sync test. That test was not in ``in_ci.txt``, and no row
belonged to it. It passed on the unchanged RTL and joined ``in_ci.txt`` in
the commit of the new rows. The pool had 18 fine-timing
lines, nine of each kind, and four packet-detector lines of the sync test,
one control and three data. The top level's new connection lies outside the
drawn folders, and the new width is in the package. Note that two of the
fine-timing lines are the elaboration check that N is large enough for the
level test. The draw keeps them because their ``if`` calls a function, and
the operator on the second line changes a digit of the message. A fault on
either could show at most as a build error, which is no kill. With two
units and two rows of each kind, each unit gave one line of each kind. Rows
48 to 51 were committed before they ran. Like every row, they are deliberate faults for
testing the tests, and the runner applies them only to copies in
``build/mutants``.

``run.py --ids 48 49 50 51`` killed all four, with no build error, time-out
or lost line, in under three seconds each. Row 48 never loads
``active_ants_r``, the antenna count A of the level test, and fired the
assertion in ``ane_fine_timing`` that the level verdict is that of the peak.
Row 49 keeps the packet detector's ``above_cnt_r`` and fired its assertion
that a detection comes 29 cycles after its sample. Row 50 divides the floor
sum by 2N instead of N/2, so F is a quarter of its value, and the
fine-timing testbench found T0 at 96 instead of 114 in its noise-only case.
Row 51 keeps ``above_power_sum_r``, so the detector reports a stale P, and
fired its assertion that a detection's power sum lies above the floor. No
survivor needed a new test case or a waiver.

Edits before release 1.0.3 moved rows 10, 15, 23, 28, 32 and 37 by one to
24 lines, and the detector's new output moved row 3 by two. They now name
their new lines. The results in the table below are from ``make mutants
JOBS=2`` on two cores of a loaded machine, with the moved rows updated. It
ran all 48 rows, killed 46 and left the waived rows 27 and 37, with no build
error, time-out or lost line. The phase took 71 s and 72 s of CPU time.

In release 1.0.5 fine timing gained a second timing reference, which
changed six files. ``ane_ltf_ref.sv`` and its ROM turn the second reference,
``ane_ltf_corr.sv`` correlates both references on one tap line,
``ane_fine_metric.sv`` forms the second metric, ``ane_fine_energy.sv`` holds
the new T0 rule (the lesser metric, the clip, the dense-run gate with its
share by antenna count, the window of the CP 1/4 limit and the choice by
bandwidth), and ``ane_fine_timing.sv`` wires the second metric in. Three
rows sit in these files, and their statements are unchanged, so all three
still apply. Row 31 (``taps_r[0] <= i_sample``, now the input of the shared
tap line) moved from line 50 to 52, row 48 from line 363 to 372, and row 50
(the primary metric's floor F, which the confirmation's floor test still
uses) from line 218 to 325. They now name their new lines. No line was
gone, so no row left the table.

A seventh draw took eight rows, every one with seed 7 and the hashed
source. The lines changed since commit ``2103d51``, the start of that change, gave 141
candidates in ``ane_fine_energy.sv``, 45 in ``ane_ltf_corr.sv``, 7 in
``ane_ltf_ref.sv``, 3 in ``ane_fine_metric.sv`` and 2 in the reference ROM.
``ane_fine_timing.sv`` gave none, because its changed lines are port
connections, declarations and assertions, so its row comes from the whole
file. The draws were:

.. code-block:: sh

   dv/mutants/draw.py --since 2103d51 --units fine_timing \
       --files rtl/sync/ane_fine_energy.sv --control 1 --data 1 --seed 7 --source sha256
   dv/mutants/draw.py --since 2103d51 --units fine_timing \
       --files rtl/sync/ane_fine_energy.sv \
       --match 'run_|dense|kept|energy_(less|near|above|max|x32)' \
       --control 1 --data 1 --seed 7 --source sha256
   dv/mutants/draw.py --since 2103d51 --units sync --files rtl/sync/ane_fine_metric.sv \
       --control 0 --data 1 --seed 7 --source sha256
   dv/mutants/draw.py --since 2103d51 --units sync --files rtl/sync/ane_ltf_corr.sv \
       --control 0 --data 1 --seed 7 --source sha256
   dv/mutants/draw.py --since 2103d51 --units fine_timing --files rtl/sync/ane_ltf_ref.sv \
       --match second --control 0 --data 1 --seed 7 --source sha256
   dv/mutants/draw.py --units fine_timing --files rtl/sync/ane_fine_timing.sv \
       --control 1 --data 0 --seed 7 --source sha256

The first draw from the energy unit gave two lines of its pipeline (rows 52
and 53). The second one draws from the names of the dense-run gate and the
choice, 29 lines, and both of its rows fell in the gate (rows 54 and 55).
The pattern ``second`` keeps the five lines of the second reference among
the seven of ``ane_ltf_ref.sv``. Rows 52 to 59 were committed with the script
change before they ran.

The draw gives ``ane_ltf_ref.sv`` and its ROM to the fine-timing test,
because that testbench instantiates ``ane_fine_timing`` at its top. Its
stand-in metric plays the metrics by label and ignores the reference signs,
though, so no fault of the reference can reach a check there. Row 58
therefore names ``test-sync``, which runs the real metric. As a check, the
same fault run against ``test-fine_timing`` survived.

``make mutants JOBS=2 MUTANT_IDS="3 31 48 49 50 51 52 53 54 55 56 57 58 59"``
ran every row of the sync and fine-timing units on two cores. It killed all
14, with no build error, time-out or lost line, in 26 s and 44 s of CPU time.
Rows 31, 48 and 50 now fail at other checks than before. Row 31 fires the
vectoring CORDIC's assertion that x stays non-negative, row 48 (the antenna
count is never loaded and stays unknown) fires the energy unit's assertion on
the run share for the active antennas, and row 50 fires the assertion in
``ane_fine_timing`` that the floor verdict is that of the peak. The new rows
failed these checks first:

.. list-table::
   :header-rows: 1

   * - Id
     - Fault
     - First error
   * - 52
     - ``b4_full_r``, the flag of a full window, holds
     - busy after the verdict (fine-timing testbench, case
       ``other_record_on_second``)
   * - 53
     - ``ev_metric_r``, the primary metric's input register, holds
     - floor verdict not that of the peak (assertion in ``ane_fine_timing``)
   * - 54
     - the dense run's span starts two labels early
     - T0 151 instead of 264 (fine-timing testbench, case
       ``gate80_span_first_out``)
   * - 55
     - the run sum adds the label that leaves it
     - T0 170 instead of 206 (fine-timing testbench, case ``noise_only``)
   * - 56
     - ``o_metric2`` holds
     - T0 915 instead of the model's 911 (sync testbench)
   * - 57
     - a half sum of the wrap hypothesis subtracts a block
     - CFO off the model's (sync testbench)
   * - 58
     - the second reference's taps turn by minus the CFO
     - T0 932 instead of the model's 956 (sync testbench)
   * - 59
     - ``run_margin_r`` holds
     - RSSI latch 79 cycles ahead of the decision (fine-timing testbench,
       case ``run_end_restart``)

Row 57 was caught at the CFO, which the primary correlations give, so its
line serves the primary reference as well as the second. No survivor needed
a new test case or a waiver.

The table now has 56 rows. The mutants phase of the two-core ``.ci/run``
on ``ae9a53f`` ran all of them: 54 killed, rows 27 and 37 survived as
waived, with no build error, time-out or lost line, in 120 s and 227 s of
CPU time. The results below are those of the selection on the sync and
fine-timing rows and of the full run on 48 rows before it, which that run
confirms.

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Kind
     - Place
     - Change
     - Result
   * - 1
     - chest
     - control
     - ``ane_chest.sv:348``
     - ``1'b1`` to ``1'b0``
     - killed
   * - 2
     - framer
     - control
     - ``ane_llr_framer.sv:459``
     - ``1'b1`` to ``1'b0``
     - killed
   * - 3
     - sync
     - control
     - ``ane_pkt_det.sv:151``
     - ``1'b0`` to ``1'b1``
     - killed
   * - 4
     - demapper
     - control
     - ``ane_demap_axis.sv:88``
     - ``-`` to ``+``
     - killed
   * - 5
     - tracker
     - control
     - ``ane_pilot_track.sv:183``
     - ``==`` to ``!=``
     - killed
   * - 6
     - detector
     - control
     - ``ane_detector.sv:203``
     - register holds
     - killed
   * - 7
     - common_math
     - control
     - ``ane_cordic_vec.sv:61``
     - ``1'b0`` to ``1'b1``
     - killed
   * - 8
     - common_fifo
     - control
     - ``ane_fifo.sv:110``
     - ``'0`` to ``'1``
     - killed
   * - 9
     - common_ram
     - control
     - ``ane_ram_1r1w.sv:89``
     - ``==`` to ``!=``
     - killed
   * - 10
     - csr
     - control
     - ``ane_csr.sv:377``
     - ``'0`` to ``'1``
     - killed
   * - 11
     - sequencer
     - control
     - ``ane_seq_issue.sv:166``
     - register holds
     - killed
   * - 12
     - feeder
     - control
     - ``ane_feeder.sv:129``
     - ``&&`` to ``||``
     - killed
   * - 13
     - fft
     - control
     - ``ane_fft.sv:113``
     - register holds
     - killed
   * - 15
     - inverter
     - control
     - ``ane_herm_inv.sv:86``
     - ``'0`` to ``'1``
     - killed
   * - 32
     - ingress
     - control
     - ``ane_ingress.sv:101``
     - ``&&`` to ``||``
     - killed
   * - 17
     - demapper
     - data
     - ``ane_demapper.sv:221``
     - ``<`` to ``<=``
     - killed
   * - 19
     - detector
     - data
     - ``ane_detector.sv:140``
     - ``+`` to ``-``
     - killed
   * - 20
     - framer
     - data
     - ``ane_llr_packer.sv:102``
     - ``'0`` to ``'1``
     - killed
   * - 21
     - tracker
     - data
     - ``ane_pilot_track.sv:197``
     - ``<=`` to ``<``
     - killed
   * - 22
     - common_math
     - data
     - ``ane_cmul.sv:53``
     - ``+`` to ``-``
     - killed
   * - 23
     - csr
     - data
     - ``ane_csr.sv:224``
     - ``'0`` to ``'1``
     - killed
   * - 24
     - sequencer
     - data
     - ``ane_seq_qdb.sv:113``
     - register holds
     - killed
   * - 25
     - feeder
     - data
     - ``ane_feeder.sv:145``
     - register holds
     - killed
   * - 26
     - common_ram
     - data
     - ``ane_ram_1r1w.sv:111``
     - ``==`` to ``!=``
     - killed
   * - 27
     - fft
     - data
     - ``ane_fft.sv:70``
     - ``>`` to ``>=``
     - waived
   * - 28
     - ingress
     - data
     - ``ane_ingress_power.sv:195``
     - ``'0`` to ``'1``
     - killed
   * - 29
     - mmse
     - data
     - ``ane_gram.sv:52``
     - ``+`` to ``-``
     - killed
   * - 30
     - common_fifo
     - data
     - ``ane_fifo.sv:123``
     - register holds
     - killed
   * - 31
     - sync
     - data
     - ``ane_ltf_corr.sv:52``
     - register holds
     - killed
   * - 33
     - chest
     - data
     - ``ane_chest_derot.sv:76``
     - register holds
     - killed
   * - 34
     - sequencer
     - control
     - ``ane_seq_issue.sv:217``
     - ``==`` to ``!=``
     - killed
   * - 35
     - chest
     - control
     - ``ane_chest.sv:161``
     - ``-`` to ``+``
     - killed
   * - 36
     - hstore
     - control
     - ``ane_hstore.sv:43``
     - ``!x`` to ``x``
     - killed
   * - 37
     - sequencer
     - data
     - ``ane_sequencer.sv:99``
     - constant plus one
     - waived
   * - 38
     - chest
     - data
     - ``ane_chest.sv:180``
     - register holds
     - killed
   * - 39
     - hstore
     - data
     - ``ane_hstore.sv:61``
     - register holds
     - killed
   * - 40
     - chan_update
     - control
     - ``ane_chan_update.sv:479``
     - register holds
     - killed
   * - 41
     - symbuf
     - control
     - ``ane_symbuf.sv:281``
     - ``==`` to ``!=``
     - killed
   * - 42
     - hstore
     - control
     - ``ane_hstore.sv:38``
     - ``==`` to ``!=``
     - killed
   * - 43
     - tracker
     - control
     - ``ane_pilot_track.sv:677``
     - ``&&`` to ``||``
     - killed
   * - 44
     - chan_update
     - data
     - ``ane_chan_update.sv:256``
     - register holds
     - killed
   * - 45
     - symbuf
     - data
     - ``ane_symbuf.sv:313``
     - ``1'b0`` to ``1'b1``
     - killed
   * - 46
     - tracker
     - data
     - ``ane_pilot_track.sv:849``
     - register holds
     - killed
   * - 47
     - hstore
     - data
     - ``ane_hstore.sv:49``
     - register holds
     - killed
   * - 48
     - fine_timing
     - control
     - ``ane_fine_timing.sv:372``
     - register holds
     - killed
   * - 49
     - sync
     - control
     - ``ane_pkt_det.sv:474``
     - register holds
     - killed
   * - 50
     - fine_timing
     - data
     - ``ane_fine_energy.sv:325``
     - ``-`` to ``+``
     - killed
   * - 51
     - sync
     - data
     - ``ane_pkt_det.sv:476``
     - register holds
     - killed
   * - 52
     - fine_timing
     - control
     - ``ane_fine_energy.sv:499``
     - register holds
     - killed
   * - 53
     - fine_timing
     - data
     - ``ane_fine_energy.sv:188``
     - register holds
     - killed
   * - 54
     - fine_timing
     - control
     - ``ane_fine_energy.sv:116``
     - ``+`` to ``-``
     - killed
   * - 55
     - fine_timing
     - data
     - ``ane_fine_energy.sv:470``
     - ``-`` to ``+``
     - killed
   * - 56
     - sync
     - data
     - ``ane_fine_metric.sv:192``
     - register holds
     - killed
   * - 57
     - sync
     - data
     - ``ane_ltf_corr.sv:216``
     - ``+`` to ``-``
     - killed
   * - 58
     - fine_timing
     - data
     - ``ane_ltf_ref.sv:117``
     - ``+`` to ``-``
     - killed
   * - 59
     - fine_timing
     - control
     - ``ane_fine_timing.sv:77``
     - register holds
     - killed

Survivors
---------

Mutant 27 is equivalent and is waived. When the rounded bin equals
``BIN_MAX`` the saturating branch returns ``BIN_MAX``, which is what the
pass-through would return. The equivalence checker proves it: ``make
mutant-equiv`` applies the mutant to a copy of the RTL, synthesizes
``ane_fft`` from the copy and proves that netlist equal to the unchanged RTL
of ``ane_fft``, with the macros compared at their pins. The proof took about
two minutes, synthesis included. The target is not part of CI. As a check that
the job can fail, the same target with ``MUTANT_EQUIV_ID=13`` (a killed mutant
of the same unit) ran out of its 30-minute budget with no answer, which the
target counts as a failure. The two-lane FFT, with its radix-2 split and two
cores, kept the function and moved it to line 70, and ``make mutant-equiv``
proved the mutant equivalent again. That run took 11 minutes with synthesis
on two threads of a loaded machine, about 8 of them in the proof.

Mutant 37 is equivalent and is waived, the second and last waiver allowed.
It starts ``limit`` at one instead of zero in ``length_limit``, the function
that fills the sequencer's constant table of PPDU length limits. The first
pass of its loop (no midamble yet) always overwrites ``limit`` with the
smaller of ``NSYM_MAX`` and the midamble period, which is at least one, so no
entry of the table can change. As a check we elaborated ``ane_sequencer``
with and without the mutant under a small probe that prints the table, and
the two tables were the same. ``make mutant-equiv MUTANT_EQUIV_ID=37
MUTANT_EQUIV_TOP=ane_sequencer`` then synthesized the sequencer from a copy
with the mutant applied and proved it equal to the sequencer's RTL (exit 0).

The other mutants below were killed by new checks in their unit tests.
Mutants 45 and 47 change no port of their unit, so those two checks read a
flag inside the design.

Mutant 3 resets ``a_valid_r`` in the packet detector to one, so in the first
cycle after a reset or a restart one extra term, built from whatever sample
sits in the input register, enters the running sums. The sync cases used to
restart between cases with no sample in flight, and the detection was only
checked to within 4 samples of the golden one. Two cases (``restart80`` and
``restart160``) now restart the detector within the STF, together with a
live sample and behind two more in the pipeline, and the detection must fall
on exactly the golden sample, which the model finds over the samples from
the restart on. The extra term makes the detector qualify one sample early.
``ane_pkt_det`` also asserts that a term enters the pipeline only for a live
sample taken outside a restart, which fires after the reset and after every
restart.

Mutant 20 leaves the packer's partial beat at all ones after a short last
beat. The input after a last beat always carries ``i_first``, which masks the
partial beat, so legal input never shows the stale bits. ``ane_llr_packer``
now asserts that the slots of the partial beat past ``fill_r`` hold zero, an
invariant that the merge relies on.

Mutant 24 never updates ``sum_zero_r`` in the quarter-dB converter, so a zero
value no longer reads as zero. The old scenarios had zero mantissas only on
absent streams, whose fields the report sets to zero itself. Note that a zero
RSSI, or a zero mantissa with a small exponent, still reads as zero with the
fault, because the computed value rounds to zero or below and is clipped. A
ninth sequencer scenario therefore reports a zero RSSI and zero SINR
mantissas with exponents 31, -32 and 12 on active streams, and ``gen.py``
expects 0 for each from the clipping rule of the report record. With the
fault the converter returns 241 and 12 quarter dB for the exponents 31 and
12.

Mutant 39 keeps the H store's write register, so every write puts an unknown
word into the RAM. The H store test compared the words read back with ``!=``,
which is unknown for an unknown word, so the check never fired. It now
compares the valid bits and the words with ``!==``, and the mutant fails with
wrong H on the first read. The same weakness had hidden most of the effect of
mutant 36, which was caught only by one stray valid bit.

Mutant 45 resets the symbol buffer's ``hold_on_r`` to armed. Every read
start sets the flag again before a tone can issue, and the hold counter
counts only while a read runs, so no port shows the fault. The update test
of the symbol buffer now requires in every cycle out of reset that the
hold is disarmed while the update is off for the read (``track_on_r``),
the rule that the hold serves only update-on reads. An update-off read with
the hold armed would wait for a refresh pointer that never moves. The
mutant fails the check in the first cycle out of reset.

Mutant 47 keeps the H store's ``wr_refresh_r``, the mark of a refresh
write-back in the write stage, at zero. Only the assertion that a refresh
write never meets a read of its half reads the mark, and the assertion
against any write under a read covers the same cycles, so the store's
ports and even its other assertions are unchanged. The H store test now
compares the mark in every cycle with the refreshes that it presented the
cycle before, by the parity of their tones. With the mutant the first
refresh of the update pass fails the check.
