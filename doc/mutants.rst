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

The table was committed before any run. A later draw keeps every row and only appends. A row leaves the table only when its mutant does not build or its line is gone, and then moves to ``dv/mutants/dropped.tsv`` with the reason, so that the script does not draw the line again. The timing rework, which registered every unit boundary and reset, removed the lines of 15 rows (M05, M07, M11, M12, M13, M14, M16, M18, M21, M22, M24, M26, M27, M29 and M30). They moved to ``dv/mutants/dropped.tsv``, and a second draw on the reworked RTL (1,652 candidate lines, same script and byte stream) appended M31 to M45. The new rows have not been run yet, so their result column is empty and ``make test-mutants`` does not run them. When ``link_reset`` was registered on entry to every module, the lines of M21 and M22 in ``ysl_retry.v`` had ``link_clear`` renamed to ``ack_clear``. Their old text was gone, so ``make test-mutants`` failed both rows. The two rows now carry the renamed text with the same fault on the same statement, and both are still killed. After later retry changes M21 fell back from ``nack_replay:1`` to ``ack_replay:1``, which the table now names. The add of M27 moved from the word loop of ``ysl_vcbuf_tx.v`` into the load of ``r2_bank_reg``, which registers the bank of every word, and the row follows it with the same operator at the first add of that line. ``test-vcbuf random:1`` kills it.

Running a row
-------------

``dv/mutants/run.py`` extracts the committed tree (``git archive HEAD``) to ``build/mutants/base``, copies it to ``build/mutants/<id>/repo`` and replaces the row's line there. The line is found by its text, at the match nearest to the recorded line number, so edits elsewhere in the file do not move a fault. A text that occurs more than once (a reset condition, for example) can land on another copy after a large rewrite, so a row whose line moved far should be checked by hand. The run records the line it used. The copy is then built and tested with the project's own make targets, run inside the copy. The runner sets ``VERILATOR`` to ``dv/mutants/verilator-o0``, which appends ``-CFLAGS -O0``, because the run is dominated by compiling testbenches.

Each unit fragment in ``mk/`` adds its suite to ``UNIT_SUITES`` as ``unit:target:testbench variable:run list variable`` (for example ``retry:test-retry:TB_RETRY:RETRY_TESTS``), and its test target runs exactly the entries of that list. One run is the target with the list set to one entry. A unit with a new testbench joins the runner by that one line, and a new link test joins by its line in ``dv/tb/tests.list``.

Before any mutant, every suite that will be used is built and run on the unmodified tree. Only runs that pass there are used, since a run that already fails cannot tell us anything. They are ordered fastest first by their clean time. A row is then tried in this order, and stops at the first run that fails:

#. the run recorded in its ``test`` column,
#. the other runs of its unit's own suite,
#. runs of the top-level testbench (``test-link``), fastest first, up to 150 s of clean run time for a unit that has its own suite, and all of them for a unit that has none.

Because the unit runs are tried fastest first, a new record names the fastest killing run as measured on the clean tree.

A row is killed when a run fails by an assertion, a scoreboard or model mismatch, or the testbench's cycle watchdog. A build error is recorded as ``not built``. A run stopped by the runner's own wall-clock limit (200 s for a unit run, four times its clean time plus 30 s for a link run) is recorded as ``timeout`` and is not a kill. The ``test`` column names the run that killed the row, or the suites that were tried.

Each row, and each clean-tree build or run, holds one job slot and compiles with one job. Under ``make -jN`` the runner takes its slots from make's jobserver, so the rows share the N jobs with the other targets of the same make and never use more than ``--jobs`` of them (``MUTANT_JOBS``, by default ``JOBS``).

Results
-------

The results in the table were recorded by ``make mutants MUTANT_ARGS=--record MUTANT_JOBS=8`` (``dv/mutants/run.py --record``) on an eight-core machine that was shared with other builds. The first pass gave clean top-level runs only 90 s, which left out ``qos_shares`` and other long runs, so the rows of ``ysl_qos`` and ``ysl_mgmt`` that survived were run again with ``MUTANT_ARGS="--record --rows M13,M29,M30"`` and the present 300 s limit, against all 48 top-level runs that pass on the clean tree.

Once ``ysl_qos`` and ``ysl_mgmt`` had unit testbenches (``make test-qos`` and ``make test-mgmt``), their four rows were run again against those suites alone. That run used a copy of ``dv/mutants/run.py`` whose unit list names the two suites and which leaves out the top-level suite, with ``--rows M12,M13,M29,M30 --jobs 2``. All 35 unit runs passed on the clean tree, and each row was killed by the first run of its suite, so the ``test`` column now names a unit run for all four. Once the runner took its suites from the unit fragments, ``dv/mutants/run.py --killed-only --own-tests --rows M12,M13,M29,M30 --jobs 3`` killed all four again, in 60 s.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed by the unit's own test
     - 26
   * - killed by the top-level test after the unit's own test passed
     - 4 (M02, M05, M06, M16)
   * - survived
     - 0
   * - waived
     - 0
   * - not built, timeout, line gone
     - 0

Every drawn line built. The first pass took 17 minutes and the second 15, most of it in the clean-tree runs and in the top-level runs of the survivors, so a full run is over the 15 minutes we aim for.

Survivors
---------

M05 and M06 survived the first pass and were killed when they were run again with ``--rows M05,M06 --record`` after the two-lane link tests and the lane-loss fixes of the testbench landed (M05 by ``far_smoke``, M06 by ``two_lane_traffic``).

M13, M29 and M30 survived every top-level run and are now killed by the unit tests written for them:

- M13 makes the settle counter wrap, so a grant follows a take after one cycle and is decided on the reservation credits from before the take. ``test-qos`` checks every grant against the precedence rule on the credits of its own model, and the first stale decision fails it. With the fault applied by hand, 11 of the 12 tests at seed 1 failed, all but ``slot_len_one``.
- M29 decodes APB ``access`` as ``psel || penable``, which completes every transfer without its wait state. ``test-mgmt`` checks that ``s_apb_pready`` is low in the first access cycle of every transfer, and the bound checker ``one_wait_state_first`` fails as well.
- M30 moves the clear of the lane counters to indices past the end, so no lane counter clears. The ``test-mgmt`` tests ``counters`` and ``lane_counters`` clear each lane counter by a write and expect zero when they read it back.

M24 makes the broadcast FIFO count read two high. The TX FIFO then takes two fewer messages and the RX side grants from two fewer entries, but credit stays consistent, so nothing is lost and only capacity changes. No test saw it until the vcbuf test ``bc_depth`` checked the depth of both broadcast FIFOs and the tokens granted after a link reset. ``dv/mutants/run.py --killed-only --rows M24`` kills it with ``test-vcbuf bc_depth:1``.

CI share
--------

``make test-mutants`` is part of ``make test``. It runs the rows recorded as killed by their unit's own suite, for every unit in ``UNIT_SUITES`` (``MUTANT_CI_UNITS``). Each row runs its recorded run first. Only if that run no longer kills does it fall back to the other runs of its unit's suite and then to the link runs that are not listed in ``dv/tb/known_issues.txt``, and a row killed that way passes with a note to update the table. No clean-tree runs are made here, because the unit tests and ``test-link`` of the same CI run show that these runs pass. The rows take at most half of the jobs (``MUTANT_CI_JOBS``), so the link runs and the unit tests, which make starts first, keep the rest. Rows that only the top-level test kills (M02, M05, M06 and M16 today) stay out, since each would need its own build of the top-level testbench.

Until this runner read ``UNIT_SUITES``, it looked for a ``BOND_SEEDS`` list that ``mk/unit_lane.mk`` does not define, so the ``ysl_bond`` rows (M05, M06) were never tried against ``test-bond``. They stay recorded as killed by the top-level test and have not been run again.

Today the share is 26 rows of all eight units. In a full ``make -k -j3 JOBS=3 tb-link lint elab test`` on a clean tree of a shared machine, the rows took 35 to 141 s each and 2,202 s together, 94% of it in the builds, and with two of the three slots they ran for 23 of the 27 minutes of the whole run.

``make mutants`` reruns every row and fails when a row recorded as killed is no longer killed or when a row has no result. Both targets print PASS or FAIL per row and a final count.
