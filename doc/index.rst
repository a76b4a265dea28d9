Bethel-RS
=========

Bethel-RS is a Reed-Solomon encoder and soft-decision decoder subsystem over
GF(2^8) for IHP SG13G2.

.. toctree::
   :maxdepth: 2

   interface
   architecture
   design_review
   test_plan
   signoff


Repository
----------

The repository holds these folders.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Folder
     - Contents
   * - ``rtl/``
     - RTL, one folder per unit, ``rtl/bth.f`` lists the shipped build
   * - ``dv/unit/``
     - unit testbenches, one folder per unit
   * - ``dv/tb/``, ``dv/model/``, ``dv/tests/cases/``
     - top-level testbench, Python reference model, test cases
   * - ``dv/gl/``
     - gate-level benches, SRAM macro models and the netlist scripts of
       ``make gl`` and ``make gl-layout``
   * - ``dv/algo/``
     - bit-exact algorithm model of the soft engine, used by its unit
       testbenches
   * - ``dv/mutants/``
     - mutant table and waivers
   * - ``dv/known_failing.txt``
     - top-level tests that are expected to fail, one a line with its scope
       (``rate`` for missed throughput targets only, ``any`` for every error)
       and its reason
   * - ``dv/coverage_waivers.tsv``, ``dv/coverage.vlt``
     - coverage exclusions, each with its reason, and the testbench files left
       out of the figures
   * - ``formal/``
     - SymbiYosys proofs, and eqy proofs of mutant equivalence in
       ``formal/eqy/``
   * - ``syn/``
     - synthesis and layout setup for IHP SG13G2
   * - ``doc/``
     - specification, architecture, design review, test plan and sign-off
   * - ``sw/include/``
     - register header for software
   * - ``scripts/``
     - table generator, elaboration check, test runner, mutant scripts,
       coverage report, toggle count with its flop list and patched Verilator
       runtime, the synthesis and layout report, and the block choice and
       abstract views of hierarchical layouts
   * - ``lint/``
     - Verilator waivers, each with its reason
   * - ``.ci/``
     - the CI script ``.ci/run``
