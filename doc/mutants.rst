Mutants
=======

The mutants are deliberate test bugs. Each one is a one-line fault in the RTL
(``==`` turned into ``!=``, a constant flipped, the arms of a ternary swapped)
that we apply to a copy of ``rtl/`` and ``dv/`` under ``build/mutants/``, never
to the repository, and then run against the one test that should catch it. The
table in ``dv/mutants/mutants.tsv`` is the record: it holds every mutant with
its file, line, unit, kind (control or data), old and new text and its test.
``dv/mutants/draw.py`` drew the 30 rows once with ``shuf`` from a fixed seed,
half of them in control logic and at least two in each unit, and it can only
add rows to the table later. ``make mutants`` first checks that every test
passes on an unmodified copy, then runs each row and writes
``build/mutants/results.tsv``. A mutant is killed when its test fails,
including by the cycle watchdog or an assertion. A build error or a wall-clock
time-out is never a kill. A survivor needs a new test or a proof of
equivalence, and at most two may be waived in ``dv/mutants/waivers.tsv``, each
with a reason. A row leaves the table only when it no longer builds or its line
is gone, and ``make mutants_apply`` checks that every row still applies without
running anything. ``MUTANT_UNITS`` limits a run to some units, so that a unit's
rows can join CI as soon as its own tests pass.
