Mutants
=======

We plant one-line faults in the RTL and check that some test fails on each. The faults are deliberate test bugs. They live in ``dv/mutants/mutants.tsv`` and are only ever applied to a copy of the tree under ``build/mutants``. The files in ``rtl/`` are never edited.

Drawing the lines
-----------------

``dv/mutants/draw.py`` lists the candidate lines of the unit files ``rtl/ysl_*.v``. The top level, the defines and ``rtl/lib`` are left out. A line is a candidate when at least one operator of the list below applies to it and it holds one of the following:

- an assignment whose right side names a signal (a right side of constants alone is a reset value, default or tie-off and is skipped),
- the condition of an ``if``,
- a numbered case label,
- a continuation line of a multi-line assignment.

A line is control when it is a condition or case label, or when it assigns a one-bit signal or a name that contains a control word (state, count, pointer, valid, ready, enable, request, grant, take, busy, timer, sequence, credit and a few more, listed in the script). Every other line is datapath. A continuation line takes the class of its assignment.

The draw found 1,010 candidate lines. They are listed in file order and shuffled once by ``shuf`` under a fixed byte stream (``openssl enc -aes-256-ctr -pass pass:ysl -nosalt`` over zeros), so the draw can be repeated exactly on the same RTL. The script then walks the shuffled list:

- it takes the first control line and the first datapath line of every unit,
- it then takes further lines in shuffled order, keeping 15 of each class and at most five per unit.

Each drawn line gets one fault. The operators that apply to the line are put in the order of the table below, and the one at position (line number modulo their count) is used, at its first site in the line.

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - ``eq_to_ne``, ``ne_to_eq``
     - ``==`` and ``!=`` swapped
   * - ``lt_to_le``, ``le_to_lt``, ``gt_to_ge``, ``ge_to_gt``
     - a compare made inclusive or strict
   * - ``and_to_or``, ``or_to_and``
     - ``&&`` and ``||`` swapped
   * - ``bitor_to_bitand``, ``bitand_to_bitor``
     - binary ``|`` and ``&`` swapped
   * - ``add_to_sub``, ``sub_to_add``
     - binary ``+`` and ``-`` swapped
   * - ``const_plus_one``, ``const_minus_one``
     - a sized constant one up or one down
   * - ``index_off_by_one``
     - a constant bit select moved by one
   * - ``invert_condition``
     - an ``if`` condition negated
   * - ``swap_ternary``
     - the arms of a ``?:`` swapped
   * - ``drop_or_term``
     - the term after an ``|`` or ``||`` removed
   * - ``stuck_enable``
     - an enable assigned ``1'b1``

The table was committed before any run. A later draw keeps every row and only appends. A row leaves the table only when its mutant does not build or its line is gone, and then moves to ``dv/mutants/dropped.tsv`` with the reason, so that the script does not draw the line again. The timing rework, which registered every unit boundary and reset, removed the lines of 15 rows (M05, M07, M11, M12, M13, M14, M16, M18, M21, M22, M24, M26, M27, M29 and M30). They moved to ``dv/mutants/dropped.tsv``, and a second draw on the reworked RTL (1,652 candidate lines, same script and byte stream) appended M31 to M45, which were committed before they were run.

When the retry store sizes became module parameters, the constant ``6'd0`` in the line of M19 became a replication of ``1'b0``. The row follows its statement with the same operator at the first constant of the new line, as rows have done before after a rename. The line of M40 changed only in its spacing, which the runner ignores. Both rows were run again on the new RTL and are still killed.

Running a row
-------------

``dv/mutants/run.py`` extracts the committed tree (``git archive HEAD``) to ``build/mutants/base``, copies it to ``build/mutants/<id>/repo`` and replaces the row's line there. The line is found by its text, at the match nearest to the recorded line number, so edits elsewhere in the file do not move a fault. A text that occurs more than once (a reset condition, for example) can land on another copy after a large rewrite, so a row whose line moved far should be checked by hand. The run records the line it used. The copy is then built and tested with the project's own make targets, run inside the copy.

Each unit fragment in ``mk/`` adds its suite to ``UNIT_SUITES`` as ``unit:target:testbench variable:run list variable`` (for example ``retry:test-retry:TB_RETRY:RETRY_TESTS``), and its test target runs exactly the entries of that list. One run is the target with the list set to one entry. A unit with a new testbench joins the runner by that one line, and a new link test joins by its line in ``dv/tb/tests.list``.

Building the copies
~~~~~~~~~~~~~~~~~~~

``make mutants`` and ``make test-mutants`` first build every testbench of the working tree (the link testbench and all unit testbenches). The copies are built with ``dv/mutants/verilate.py`` in place of Verilator. It runs Verilator as usual and then copies from the working tree's build every object and precompiled header whose dependencies are byte for byte the same in the copy, so make compiles only the generated files that the fault changed and links the rest. A one-line fault usually changes one generated file. When it also renames Verilator's temporaries, the model header changes and the whole model compiles again, and that build is made at ``-O0``. The objects reused are of the same flags as the copy's own, because the copy runs the same fragments.

Order and verdicts
~~~~~~~~~~~~~~~~~~

``make mutants`` first builds and runs every suite of a unit that has a row on the unmodified tree. Only runs that pass there are used, since a run that already fails cannot tell us anything. They are ordered fastest first by their clean time. A row is then tried in this order, and stops at the first run that fails:

#. the run recorded in its ``test`` column,
#. the other runs of its unit's own suite,
#. runs of the top-level testbench (``test-link``) that are not listed in ``dv/tb/known_issues.txt``, fastest first by ``dv/tb/test_seconds.txt``, up to 150 s of clean run time for a unit that has its own suite, and all of them for a unit that has none.

The link runs are not all run on the clean tree first, because together they take close to an hour. Instead a link run that fails under a fault is run once on the clean tree, and it is a kill only if it passes there. ``MUTANT_ARGS=--fresh`` leaves out the first step, so that the unit's own runs come first and a new record names the fastest killing run of the unit.

A row is killed when a run fails by an assertion, a scoreboard or model mismatch, or the testbench's cycle watchdog. A build error is recorded as ``not built``. A run stopped by the runner's own wall-clock limit (200 s for a unit run, four times its clean time plus 30 s for a link run) is recorded as ``timeout`` and is not a kill. The ``test`` column names the run that killed the row, or the suites that were tried.

A row recorded as ``equivalent`` names an eqy script in its ``test`` column. The runner applies the fault to a copy, links the clean tree beside it as ``gold`` and runs eqy there, and the row passes only if eqy proves every partition. A row recorded as ``waived`` is run like any other and passes while nothing kills it. Its ``reason`` column says why no test can.

Each row, and each clean-tree build or run, holds one job slot and compiles with one job. Under ``make -jN`` the runner takes its slots from make's jobserver, so the rows share the N jobs with the other targets of the same make and never use more than ``--jobs`` of them (``MUTANT_JOBS``, by default ``JOBS``).

Results
-------

The results in the table were recorded by ``make -j3 JOBS=3 mutants MUTANT_ARGS=--record MUTANT_JOBS=3`` on an eight-core machine that was shared with other builds, in 19 minutes. M02 and M06 had been recorded as killed by link runs. ``MUTANT_ARGS="--record --fresh --rows M02,M06"`` then found that their units' own suites kill them, so no row now needs a build of the link testbench.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed by the unit's own test
     - 28
   * - killed by the top-level test only
     - 0
   * - survived
     - 0
   * - equivalent, proved by eqy
     - 1 (M38)
   * - waived
     - 1 (M32)
   * - not built, timeout, line gone
     - 0

Every drawn line built.

Survivors
---------

M32 and M38 survived their unit suites and the 51 fastest link runs. After the last merge of the unit changes, the rows whose files had changed (M01, M02, M06, M15, M17, M31, M32, M38 and M45) were run again with ``--record``. All killed rows were killed by the same runs, M38 was proved again, and M32 survived test-bond and the 53 fastest link runs.

- M38 reads the second of three copies of the demultiplexer's one-hot read pointer where the third was read. The copies share their reset and update and exist only to split the fanout, so the fault changes nothing. ``dv/mutants/M38.eqy`` proves it. The copies are left unmatched between the two designs and start from their reset value, so the proof covers every state reached after a reset. With a fault that rotates the pointer instead, the same script fails on ``head_break``, which shows that the proof can fail.
- M32 is waived. It declares link failure after ``WAKE_TIMEOUT`` + 1 cycles without an ACTIVE lane instead of ``WAKE_TIMEOUT``. The timeout counts from the loss of the last lane inside the chip, which no port shows to the cycle, and the specification states no cycle-exact delay from that loss to the link reset. A bond test that counts from the lane state to ``link_lost`` would kill it once the unit contract states that delay.

CI share
--------

``make test-mutants`` is part of ``make test``. It runs every live row. A row recorded as killed runs its recorded run first. Only if that run no longer kills does it fall back to the other runs of its unit's suite and then to the fastest link runs that are not listed in ``dv/tb/known_issues.txt``, and a row killed that way passes with a note to update the table. No clean-tree runs are made here, because the unit tests and ``test-link`` of the same CI run show that these runs pass. A row recorded as equivalent or waived is not run in CI. The target checks only that its line is still in the RTL, and ``make mutants`` repeats the proof and the runs. A row with any other result fails. The rows take at most half of the jobs (``MUTANT_CI_JOBS``), so the link runs and the unit tests keep the rest.

We ran ``make -j4 JOBS=4 test-mutants`` alone, with the testbenches already built, on an eight-core machine whose load average stayed near 20 from other builds. Its two row slots took 8.4 minutes, and the 28 killed rows took 942 s together, 7 to 122 s each (M33, whose fault changes the model header, is the longest). An earlier run under heavier load took 14.5 minutes. Under ``make -j8 JOBS=8`` in CI the rows get four slots next to the link runs. Before the copies reused the clean objects, the 26 rows of the old share took 2,202 s together in a full CI run on the same kind of machine.

``make mutants`` reruns every row and fails when a row recorded as killed is no longer killed, when a proof fails, or when a row ends neither killed, proved nor waived (a survivor, a timeout or a build error). Both targets print PASS or FAIL per row and a final count.
