=======================
Semnan last-level cache
=======================

Semnan is a 32 MiB inclusive last-level cache of 16 slices, shared by 16
cores and one I/O agent, with an exact directory in every tag and secure
victim selection. Each document below is plain reStructuredText and builds on
its own with docutils.

- ``interface.rst``: ports, protocol and registers, enough to verify from.
- ``microarchitecture.rst``: how the router, slices and monitor are built.
- ``protocol_models.rst``: the Murphi models, their checks and their limits.
- ``design_review.rst``: the review findings, their fixes and covering tests.
