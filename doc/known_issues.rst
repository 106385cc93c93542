Known issues
============

Failing tests, missed targets and features not yet built are listed here,
one bullet each. The test runner reads the test entries and reports their
failures as known.

