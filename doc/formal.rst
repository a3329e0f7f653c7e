Formal checks of the retry unit
===============================

We check ``ysl_retry`` with SymbiYosys inside the wrapper ``formal/ysl_retry_formal.sv``. The wrapper drives the unit from a framer model and a receive-check model written from the unit contracts, and holds every property as an immediate assertion. The same properties are written as concurrent SVA in ``dv/sva/ysl_retry_formal_sva.sv``, bound to ``ysl_retry`` for the unit test.

The unit has no size parameters, so it is checked at full size (1,024-entry data store, 64-entry seq table) and the environment is kept small instead. Every flop behind ``ysl_clock_gate`` is moved onto ``clk`` with the gate enable as a clock enable by ``formal/ungate.tcl``, so one solver step is one cycle. This assumes that every gate enable is settled before the rising edge, which holds because every enable is a function of ``clk`` flops and cycle-stable inputs.

``make formal`` runs the tasks below (outside ``make test``). A task that does not finish within 300 s fails.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
     - Result
   * - Stores free only items covered by a valid acknowledgement
     - ``free_in_range``, ``free_covered``, ``free_exact_data``, ``free_exact_bc``, ``free_exact_fct``, ``kept_data``
     - bounded, depth 9
   * - Replay in sequence order after the acknowledged item, whole items, ending on the newest item
     - ``replay_content``, ``replay_order``, ``replay_in_replay``, ``replay_whole_items``, ``replay_complete``
     - bounded, depth 9
   * - At most 63 items outstanding, stores never overfilled, room outputs honoured
     - ``window_reported``, ``window_outstanding``, ``store_pointer``, ``data_in_store``, ``bc_in_store``, ``fct_in_store``, ``room_window``, ``room_data``
     - bounded, depth 9
   * - Feedback taken with the wrong polarity changes nothing
     - ``wrong_pol_acked``, ``wrong_pol_free``, ``wrong_pol_req``, ``wrong_pol_p_tx``
     - bounded, depth 9
   * - With ``rp_ready`` high the replay ends within 6 + 2n + ceil(E/4) cycles (n items, E data entries outstanding at ``rp_start``)
     - ``replay_bounded``
     - bounded, depth 9

The room outputs are registered, so ``room_window`` and ``room_data`` check the flag of the cycle after the one in which the counted items plus ``st_pend_items`` exceed 61, or the counted data entries plus ``st_pend_data`` exceed 884.

Depth is counted in cycles from the reset cycle (``make formal``, task ``bmc``, smtbmc with yices). No property is proved unbounded. The task ``prove`` runs ``abc pdr`` on the same wrapper at full size. It does not finish within 300 s. PDR reaches frame 7, with 5 of the assertion outputs proved and the others still open, and it reports no counterexample. The names of the proved outputs are not recovered from the AIGER model, so no property is listed as proved, and the task counts as a failure of ``make formal``. Depth 10 did not finish within 300 s with yices or boolector, so that run is a failure and is not listed as a result. The task ``cover`` reaches a replay of two items, an ACK during a replay, a replay restart, a wrong-polarity feedback word and an ACK timeout within 16 cycles, which the bounded depth does not reach. The properties are therefore not yet checked on a complete replay by the prover. The SVA versions passed on complete replays in the 16 cases of the retry unit test, built by hand with the checker added. ``make test-retry`` compiles the checker only once ``dv/sva/ysl_retry_formal_sva.sv`` is in ``RETRY_SVA``.

What is assumed
---------------

- Items are started only with room of their kind, at most three are started and not reported, and they are reported in order, up to two in a cycle with at most one frame end and at most one FCT. ``st_pend_items`` is the number started and not reported, and ``st_pend_data`` charges every started data frame its largest size (six entries) less the entries it has written, which is an upper bound as the contract allows.
- A data frame is SDF and one to four data words, and its end entry is written in the cycle it is reported. No other end entry is written in between.
- No item is started during a replay request or a replay, and ``rp_start`` comes only with ``rp_req`` at a frame boundary or inside a replay.
- Feedback is any word in any cycle, at most one a cycle. ``cfg_ack_timeout`` is 2 to 8 cycles. ``link_reset`` can come in any cycle, and the unit, the models and the checks act on it one cycle later, because the unit registers it on entry.

What is not covered
-------------------

- No unbounded proof holds. PDR does not finish in its time limit, k-induction was not run, and the bounded depth does not reach a whole replay.
- The reduced size the requirements allow was not built. The unit has no size parameters, and its pointer and row widths are written for the 1,024-entry store and the 64-row seq table.
- The rule that a data frame of more than four words holds the next start for a cycle, on which the 884-entry limit rests, belongs to txfrm and is not in the framer model.
- ``free_covered`` accepts any word of the right polarity and sequence since link reset. A held word taken after two polarity toggles is valid under the specification and is accepted.
- Frames are at most six entries, a beat with an FCT before a data frame end is not generated, and ``retry_hold`` is free.

Two-lane deskew
===============

We check the bond receiver ``ysl_bond_rx`` with SymbiYosys inside the wrapper ``formal/ysl_bond_formal.sv``. The wrapper holds a transmitter model, two lanes as delay lines in front of lane FIFOs, and the checks. The transmitter sends one-lane beats on lane 0, then the switch marker beat with mask 0011 on both lanes, then two words a lane per beat with marker beats at any beat. Each lane delays its words by a constant number of cycles that the solver picks from 0 to ``SKEW``. A cycle carries two words a lane, so a skew of ``SKEW`` cycles is ``2 * SKEW`` words. Lanes 2 and 3 stay outside the set and empty. Every data word carries a 4-bit key that counts up from 0 in transmit order.

The clock gate of the assembly buffer is replaced by ``formal/ysl_clock_gate_open.v`` with ``cg_test_en`` tied high, which is exact because the real gate passes the clock whenever ``test_en`` is high.

``make formal`` runs the bonding tasks through the target ``formal-bond``, each with a limit of 900 s. A task that does not finish within it fails.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
     - SVA, run in Verilator
   * - Every word that leaves the receiver carries the next key, so words leave in transmit order with none lost or repeated
     - ``order_kept``
     - ``order_kept`` in ``dv/sva/ysl_bond_order_sva.sv``, bound to ``ysl_bond`` in ``make test-bond``
   * - No break and no marker error while every lane of the set stays ACTIVE with no code error
     - ``break_has_cause``
     - ``break_has_cause`` in the same checker
   * - The lane FIFOs never overflow, so the receiver keeps up with the line at the largest skew
     - ``fifo_room_0``, ``fifo_room_1``
     - none, the FIFOs belong to the model
   * - No pop on a lane outside the two
     - ``pop_in_lanes``
     - none

The SVA checker resynchronizes its key after a break, because ``make test-bond`` loses lanes on purpose. Its keys are 24 bits wide, so it is checked there on real sequence numbers.

Results
-------

.. list-table::
   :header-rows: 1

   * - Task
     - Engine and size
     - Result
   * - ``prove_order``
     - abc pdr, ``order_kept`` alone, ``SKEW`` 1 (0 to 2 words), lane FIFOs of 8 words
     - fails: did not finish within 900 s
   * - ``prove_break``
     - abc pdr, ``break_has_cause`` alone, same size
     - fails: did not finish within 900 s
   * - ``bmc``
     - abc bmc3, every property, ``SKEW`` 8 (0 to 16 words), lane FIFOs of 32 words
     - passes to depth 13 (72 s)
   * - ``cover``
     - smtbmc yices, ``SKEW`` 8, depth 20
     - passes: the switch to two lanes with lane 1 delayed by 8 cycles and lane 0 by none is reached in step 13, and eight words delivered after the switch marker in step 9

On an earlier version of the receiver, which gated the lane FIFO heads with the unregistered lane states and had no warm-up cycles in the wrapper, the same PDR runs proved ``break_has_cause`` in 112 s and ``order_kept`` in about 6.5 minutes, both converged. Those runs do not count for the committed RTL. No unbounded result therefore stands.

Depth is counted in cycles from the reset cycle. The first word leaves two cycles after reset, so depth 13 reaches the switch with the full skew only in its last step, and no word after a fully skewed switch is checked by ``bmc``. The results are for the committed RTL, run on a machine shared with other jobs.

What is not covered
-------------------

- No unbounded proof finished on the committed RTL. The proof tasks are sized for a skew of at most one cycle (two words a lane), and the full range of 16 words a lane is checked only to the bounded depth above.
- Keys are 4 bits, so a fault that drops exactly a multiple of 16 words between two delivered words would pass. The SVA checker in ``make test-bond`` uses 24-bit keys.
- Code errors, lane loss, corrupted markers and hunting after a break are not modelled. The switch from one lane to two is the only lane-set change.
