Hydroid LLC
===========

Hydroid is a partitioned write-back last-level cache with a bank-aware set
hash, completion-queue stash windows and a bounded flush.

- `Interface specification <interface.rst>`_ defines the ports, registers,
  ordering rules, errors, reset and performance targets.
- `Architecture <architecture.rst>`_ describes how the block is built.
- `Design review <design_review.rst>`_ lists the faults found in the plan and
  the tests that cover them.
- `Test plan <testplan.rst>`_ lists the invariants, tests, targets and cover
  points.
