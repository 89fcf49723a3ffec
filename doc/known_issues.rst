==============
Known Issues
==============

.. sectnum::

Failing tests, missed targets and features not yet built are listed here, one line each with the
reason. A test listed here stays in the test list with the status ``known``, so it runs in every
``make test`` and its result is printed, but it does not fail the run.

Failing tests
=============

None listed yet.

Missed targets
==============

None listed yet.

Features not yet built
======================

None listed yet.
