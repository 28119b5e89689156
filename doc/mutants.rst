.. ===========================================================================
.. mutants.rst : mutant check of the test suite
.. ===========================================================================

==============================
Clarksdale-TTC Mutant Check
==============================

1 Method
========

The mutant check plants one-line faults in a copy of the RTL and runs the
test named for each one against that copy. The faults are deliberate test
bugs and never enter the design. They are kept in ``dv/mutants.tsv`` with
their file, line, old text, new text, test and status, and the table is
committed before a run. ``scripts/mutants.py draw`` only appends rows. A row
leaves the table only when its mutant does not build or its line is gone.

Lines are drawn once with ``shuf`` and the fixed random source
``dv/tests/cases/mutants_random_source.bin``, from the unit's RTL files.
Blank lines, comments, parameters, loop headers and lines that only declare
are skipped. With ``--control-half`` half of the lines come from control
logic (lines with ``always``, ``if``, ``else``, ``case`` or a state name).
A unit's rows run in ``make mutants`` once the unit is listed in
``dv/mutants_units.txt``, in the landing where its own tests first pass.

2 Operators
===========

Each drawn line gets one fault from the following fixed list. Where several
apply, a hash of the file and line number chooses among them, so the choice
does not depend on the order of draws. A substitution acts on its first
match outside a bit select.

=====================  ===============================================
Operator               Fault
=====================  ===============================================
``eq_to_ne``           ``==`` becomes ``!=``
``ne_to_eq``           ``!=`` becomes ``==``
``lt_to_le``           ``<`` becomes ``<=``
``gt_to_ge``           ``>`` becomes ``>=``
``ge_to_gt``           ``>=`` becomes ``>``
``add_to_sub``         ``+`` becomes ``-``
``sub_to_add``         ``-`` becomes ``+``
``and_to_or``          ``&`` becomes ``|``
``or_to_and``          ``|`` becomes ``&``
``land_to_lor``        ``&&`` becomes ``||``
``lor_to_land``        ``||`` becomes ``&&``
``xor_to_xnor``        ``^`` becomes ``~^``
``drop_bitnot``        a ``~`` is removed
``drop_lognot``        a ``!`` is removed
``one_to_zero``        ``1'b1`` becomes ``1'b0``
``zero_to_one``        ``1'b0`` becomes ``1'b1``
``shl_to_shr``         ``<<`` becomes ``>>``
``shr_to_shl``         ``>>`` becomes ``<<``
``const_plus_one``     a decimal or sized constant is increased by one
``invert_if``          the condition of an ``if`` is negated
``drop_reset_assign``  an assignment in a reset branch is removed
=====================  ===============================================

3 Outcomes
==========

Every named test must first pass on the unchanged RTL, or no mutant is
judged. The outcomes are listed in the following table. Only ``killed``
passes, apart from survivors whose status holds ``equivalent:`` and the
proof of ``make formal`` that shows them equivalent, and at most two
survivors whose status holds ``waived:`` and a reason.

=============  ======================================================
Outcome        Meaning
=============  ======================================================
``killed``     The testbench started and the test failed, including
               a failure of its cycle watchdog.
``survived``   The test passed on the mutant.
``nobuild``    The test failed before the testbench printed its start
               line. The row is removed from the table.
``stale``      The old text is no longer at its line or anywhere else
               exactly once. The row is removed from the table.
``timeout``    The wall-clock limit of the run ended the test. This
               is not a kill.
=============  ======================================================

A survivor gets a new test, or a proof of equivalence before it is waived.
M059 widens the zero extension of each term of the derandomizer's region
count sum, which is truncated to its own width, so no bit changes. The tasks
of ``dv/formal/m059.sby`` prove the two sums equal for every input at 4 and
16 boards, and fail when the mutant's sum is changed by one.
