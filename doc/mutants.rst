Mutants
=======

The mutants are deliberate test bugs. Each one is a one-line fault in the RTL
(``==`` turned into ``!=``, a constant flipped, ``&&`` turned into ``||``) that
we apply to a copy of the design under ``build/mutants/``, never to the
repository, and then run against the one test that should catch it. The table
in ``dv/mutants/mutants.tsv`` is the record. It holds every mutant with its
file, line, unit, kind (control or data), old and new text and its test.
``dv/mutants/draw.py`` drew the 30 rows once with ``shuf`` from a fixed seed,
half of them in control logic and at least two in each unit, and it can only
add rows to the table later. A second table, ``dv/mutants/placed.tsv``, holds
faults that we placed by hand on the allocation and fast-fail logic (see
`Faults placed by hand`_).

Running them
------------

``make mutants`` runs both tables in one pass (``MUTANT_TABLES`` names them).
It first runs every test of the tables on an unmodified copy. The rows of a
test that fails there are reported as not run, and the run fails, because no
kill against that test would mean anything. Each other row is then copied,
patched and run, up to ``MUTANT_JOBS`` (4) at a time, and the slowest tests
start first. The results go to ``build/mutants/results.tsv``, and the run
ends with one summary line per table and one line over both, for example::

    mutants.tsv: 28 killed, 1 equivalent, 1 survived (1 waived), 0 no-build, 0 timeout, 0 gone, 0 not run
    placed.tsv: 14 killed, 0 equivalent, 0 survived (0 waived), 0 no-build, 0 timeout, 0 gone, 0 not run
    44 passed, 0 failed

A mutant is killed when its test fails, including by an assertion or by the
cycle watchdog of the testbench. A build error is never a kill, and neither is
a wall-clock time-out. A mutant run stops at the first test that cocotb reports
as failed, because that already kills it, and a broken design often makes every
later test wait for its own time limit. A run may take eight times as long as
its test did on the unmodified copy, plus three minutes, before it is stopped.

Where a line has moved, the script finds it again by its old text, first in its
own file and then in the other files of the same folder (a unit that was split
keeps its lines there). A row leaves the table only when it no longer builds or
its line is gone, and ``make mutants_apply`` checks that every row still
applies without running anything. ``MUTANT_UNITS`` and ``MUTANT_IDS`` limit a
run to some units or rows.

Closing a survivor
------------------

A survivor needs a new test that kills it or a proof that it is equivalent.
A proof is an eqy configuration ``dv/mutants/equiv/<id>.eqy``, with ``@GOLD@``
and ``@GATE@`` standing for the unmodified copy and the patched one. ``make
mutants`` runs it for every survivor that has one, and a row whose proof passes
is counted as equivalent. At most two survivors may be waived in
``dv/mutants/waivers.tsv``, each with its reason, and the limit holds for both
tables together. A mutant id must be unique over both tables.

The first runs left these survivors, and this is how each was closed:

* m06 sits in the branch of the matcher that is built only when the table has
  512 tags, and the unit test ran at 64 and 8 tags. The table testbench now
  also runs ``test_short_random_events`` at 512 tags.
* m01, m02, m08, m09, m11 and m21 failed early tests, but a later test then
  waited forever or for its own time limit, and the runs ended on the wall
  clock. A run now stops at the first failed test.
* m22 failed no test until one waited forever for ``lp_req``. The ingress and
  link testbenches now stop with ``$fatal`` 20,000 cycles after the last
  reset. Every test there starts with a reset and runs a few thousand cycles
  at most. The line of m22 has since gone (see below).
* m20 changes the start-of-packet bit of the inbound port in the requester
  build, where valid is tied low and nothing reads the port. eqy proves the
  link, wired as the requester top wires it, equal with and without the
  mutant. The proof uses an 8-bit data path, 4-entry RX queues and 8 tags to
  stay small. The mutated line does not depend on these sizes. The wrapper
  leaves ``port_en`` as a free input, so the proof holds for any sequence of
  it, not only the one the top's reset flop gives.
* m15 is waived. It changes only the reset value of ``clear_valid_q``, and the
  clear it causes in the first cycle after reset finds every destination
  already reset, with no strikes to clear and none to block. No eqy proof
  was tried, because eqy compares the next-state logic of matched registers,
  and a reset value differs there even though no output can show it.

Changes to the table
--------------------

Rows m05, m12, m13 and m23 left the table because the lines they changed are
gone: the error log's record queue replaced m05's line, the timeout engine's
write register and mark stage replaced the lines of m12 and m13, and the
completer's free-slot pick replaced m23's. Rows m31 to m34 were drawn in
their place with ``draw.py --add 4`` and committed before they were run.
Mutant m32 first ran into the wall-clock limit, which is no kill. The timeout
unit tests then got a cycle watchdog on every open-ended wait, and the
watchdog kills it. Mutant m34 survived its first run, so the completer got a
test of inbound messages of unknown type (``test_unknown_inbound_dropped``),
which kills it.

Later changes to the ingress, table, matcher, reorder buffer, timeout engine,
completer, registers and link moved most lines. Every row was looked up again
by its old text in its own file, and where the text is found exactly once the
row now points at that line. Two rows left the table because their lines are
gone:

* m19 changed ``assign lp_req = (state == PWR_REQ);``. ``lp_req`` is now a
  port flop, cleared by ``port_en`` at the first edge of a reset and loaded
  from the next power state, and no line of that form is left.
* m22 changed ``assign credit_owed = (owed_vc0 != '0) | (owed_vc1 != '0);``.
  ``credit_owed`` now also covers the registered credit outputs, and the
  statement spans two lines with four terms, so the old line is gone.

The line of m20 is still there in the requester branch of the link receiver,
but it was realigned with its neighbors. Its old and new text were updated to
the new spacing and the fault is the same. Rows m35 and m36 were drawn in
place of m19 (data) and m22 (control) with ``draw.py --add 2`` and the seed
the table already uses, which gives one control and one data row, so the
table again holds 30 rows, 15 of them in control logic. The table was
committed before any of its rows was run.

Results
-------

The table below was measured with ``make mutants MUTANT_JOBS=3`` (``SIM`` and
``SEED`` at their defaults, so the unit tests ran on the simulator named in
``tools/`` and the table tests on Verilator). It ended with::

    28 killed, 1 equivalent, 1 survived (1 waived), 0 no-build, 0 timeout, 0 gone, 0 not run
    30 passed, 0 failed

An earlier run of the same table could not run the four register rows,
because ``test_regs`` failed on the unmodified copy while the bridge
testbench read the local-memory master's valids before the output flops had
sampled reset. Once the testbench waited for the first clock edge, the whole
table was run again and gave the result above. The m20 proof ran and passed,
and the waiver of m15 was checked against the changed health manager and
still holds.

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Kind
     - Result
     - Killed by
   * - m01
     - ingress
     - data
     - killed
     - ``test_unit_ingress``
   * - m02
     - ingress
     - control
     - killed
     - ``test_unit_ingress``
   * - m03
     - ort
     - data
     - killed
     - ``test_unit_ort``
   * - m04
     - ort
     - control
     - killed
     - ``test_unit_ort``
   * - m06
     - rsp_match
     - data
     - killed
     - ``test_unit_ort`` (``test_short_random_events`` at 512 tags)
   * - m07
     - rsp_match
     - control
     - killed
     - ``test_unit_ort``
   * - m08
     - rob
     - data
     - killed
     - ``test_unit_rob``
   * - m09
     - rob
     - control
     - killed
     - ``test_unit_rob``
   * - m10
     - rob
     - control
     - killed
     - ``test_unit_rob``
   * - m11
     - rob
     - control
     - killed
     - ``test_unit_rob``
   * - m14
     - timeout
     - data
     - killed
     - ``test_unit_timeout`` (watchdog)
   * - m15
     - health
     - control
     - survived, waived
     - none, see above
   * - m16
     - health
     - data
     - killed
     - ``test_unit_health``
   * - m17
     - health
     - data
     - killed
     - ``test_unit_health``
   * - m18
     - health
     - data
     - killed
     - ``test_unit_health``
   * - m20
     - link
     - data
     - equivalent
     - none, eqy proof ``dv/mutants/equiv/m20.eqy``
   * - m21
     - link
     - control
     - killed
     - ``test_unit_link`` (bridge build)
   * - m24
     - completer
     - control
     - killed
     - ``test_unit_completer``
   * - m25
     - completer
     - data
     - killed
     - ``test_unit_completer``
   * - m26
     - completer
     - data
     - killed
     - ``test_unit_completer``
   * - m27
     - regs
     - data
     - killed
     - ``test_regs`` (``test_regs_interrupts``)
   * - m28
     - regs
     - control
     - killed
     - ``test_regs`` (``test_regs_access``)
   * - m29
     - regs
     - control
     - killed
     - ``test_regs`` (``test_regs_access``)
   * - m30
     - regs
     - control
     - killed
     - ``test_regs`` (``test_regs_interrupts``)
   * - m31
     - ort
     - data
     - killed
     - ``test_unit_ort``
   * - m32
     - timeout
     - data
     - killed
     - ``test_unit_timeout`` (watchdog)
   * - m33
     - completer
     - control
     - killed
     - ``test_unit_completer``
   * - m34
     - completer
     - control
     - killed
     - ``test_unit_completer`` (``test_unknown_inbound_dropped``)
   * - m35
     - ingress
     - control
     - killed
     - ``test_unit_ingress``
   * - m36
     - ort
     - data
     - killed
     - ``test_unit_ort``

The regs rows first named ``test_top``, which runs the whole requester build
for tens of minutes. They now name ``test_regs``, the register test of the
bridge build, which reads the interrupt status, the counters and the health
state back through APB.

Faults placed by hand
---------------------

Release 1.0 changed how ingress judges and allocates a request. The health
manager answers its four lookups from flops, loaded through one next-state
function with the changes of the cycle forwarded. Stage 4 and the TX head
each choose between two answers (``s4_fresh``, ``h_fresh``), and ingress keeps
its own count of free read slots and its own bitmap of free local tokens,
which the reorder buffer refills from flops. A random draw lands on little of
this logic, so we placed 14 faults on it by hand in ``dv/mutants/placed.tsv``
(rows h01 to h14). Each is the kind of slip this logic invites: a forwarding
path dropped or pointed at the wrong destination, the wrong answer taken, a
count off by one, or a return lost or repeated.

The rows are not drawn, so ``draw.py`` never writes this table, and rows are
added to it by hand. Every other rule holds as for the drawn table. Each row
is applied to a copy only, leaves the table only if it no longer builds or
its line is gone, and names the unit test that should catch it. No row needs
a top-level test, because the health manager, ingress and reorder buffer
testbenches check these interfaces cycle by cycle.

.. list-table::
   :header-rows: 1

   * - Id
     - Line
     - Kind
     - Fault
     - Killed by
   * - h01
     - ``atl_health.sv`` 395
     - control
     - A drain's end (release or timeout) is not forwarded to the lookups
     - ``test_lookup_every_change``
   * - h02
     - ``atl_health.sv`` 395
     - data
     - A drain's end is forwarded to the destination on the command port
     - ``test_lookup_drain_end_beside_command``
   * - h03
     - ``atl_health.sv`` 397
     - control
     - A strike on port 0 is not forwarded
     - ``test_random_against_model``
   * - h04
     - ``atl_ingress_pipe.sv`` 468
     - data
     - Stage 4 takes its own answer in its first cycle too
     - ``reads_many_ids_one_per_cycle``, ``local_completions``
   * - h05
     - ``atl_ingress_pipe.sv`` 476
     - control
     - Stage 4 keeps stage 3's answer while stage 3 holds a request
     - ``low_power_and_session_hold_traffic``, ``health_change_in_every_pipeline_cycle``
   * - h06
     - ``atl_ingress_pipe.sv`` 246
     - control
     - A DRAINING destination does not fail fast
     - ``local_completions``
   * - h07
     - ``atl_ingress_tx.sv`` 179
     - data
     - The head takes its own answer in its first cycle too
     - ``reads_many_ids_one_per_cycle``, ``head_abort_and_discard``
   * - h08
     - ``atl_ingress_tx.sv`` 226
     - control
     - The head keeps the pre-head's answer while the pre-head is full
     - ``head_held_for_credit_while_destination_fails``
   * - h09
     - ``atl_ingress_pipe.sv`` 494
     - control
     - A read is allocated with one slot fewer than it needs
     - ``local_completions``
   * - h10
     - ``atl_ingress_pipe.sv`` 551
     - data
     - A slot return is lost when a read reserves in the same cycle
     - ``reads_many_ids_one_per_cycle``
   * - h11
     - ``atl_ingress_pipe.sv`` 582
     - data
     - A token return is lost when a local token is taken in the same cycle
     - ``credits_at_zero_with_same_cycle_return``
   * - h12
     - ``atl_ingress_pipe.sv`` 571
     - control
     - Tokens returned on the write lane are never set free
     - ``random_traffic_with_backpressure`` (watchdog)
   * - h13
     - ``atl_rob.sv`` 808
     - control
     - A slot is returned one cycle early, before it has passed the free list
     - ``test_order_one_id``
   * - h14
     - ``atl_rob.sv`` 776
     - control
     - A read-lane token return stays asserted and repeats the token
     - ``test_order_one_id``

The first test named is the one that stopped the run. In h04, h05 and h07 it
failed on an unknown value, because the wrong answer belongs to a stage
register that no request had loaded yet. We ran the whole ingress test file on
those copies too, and the second test named fails on its own checks, as does
the ingress checker (``a_no_link_tag_when_down`` or ``a_head_failed_state``).

Mutant h02 survived the first run. The lookup tests had always ended a drain
while the last command still named the drained destination, so the command
port and the drain slot gave the same destination. The register block holds
the last command's destination on that port, so in the block the fault gives
a failed destination a HEALTHY answer for one cycle, and a request allocated
then takes a tag instead of completing with DEST_FAILED. We added
``test_lookup_drain_end_beside_command`` to the health manager's tests. It
fails a second destination by command while the drain waits, ends the drain
once by its answer and once by its timeout, and checks every lookup answer
against the model. It kills h02.

The rows were measured with ``make mutants MUTANT_JOBS=2 MUTANT_UNITS="health
ingress rob"`` (``SIM`` and ``SEED`` at their defaults), which also ran the
drawn rows of those three units. It ended with::

    mutants.tsv: 10 killed, 0 equivalent, 1 survived (1 waived), 0 no-build, 0 timeout, 0 gone, 0 not run
    placed.tsv: 14 killed, 0 equivalent, 0 survived (0 waived), 0 no-build, 0 timeout, 0 gone, 0 not run
    25 passed, 0 failed
