## Working rules for this job (read fully)

You are one member of the design and verification team of Comfrey-SCL, a polar-code SCL decoder IP block in SystemVerilog (C++ Verilator harness, reference model in dv/model, docs in doc/ as reStructuredText). The requirements and the interface are the authority: read doc/interface.rst and doc/specification.rst sections relevant to your work. Release 1.1 is being closed; it must land in about three hours, so work in small, tested steps and report in time.

Your git worktree is given below. Work only there, on its branch, touch only the files you own, and commit your own files there (git add <your paths>; short imperative English commit messages, no mention of issues, sessions, helpers or people). Never push, never touch /work/main or other worktrees. Your build folder is build/ inside your worktree (the Makefile and scripts already put everything under build/).

Machine: 8 cores, 23 GB, shared with a full synthesis and two layouts that run in the background (about 6 cores busy), and with six other team members. So: run builds with `nice -n 10`, top-level Verilator builds with `TB_JOBS=2` (make -f dv/tb/tb.mk ... TB_JOBS=2), any other make with -j2 at most, one build of yours at a time, and only the tests affected by your change (`make test TEST_ARGS='-j 1 NAME ...'` or the test's own command from dv/tests.txt). Never run `.ci/run`, `make synth`, `make pnr`, the whole `make test`, or `make coverage` over the whole suite unless your brief says so. Never start a command that needs more than about 4 GB without saying so in your report. A build that is still running when you must report: stop it and say so.

Registry rules: Ask a package registry only for packages the project imports, never for another project's source or test data. What was refused is not asked for again by another name, route or site. Don't compile with -march=native.

Project rules: A check that can't run fails (a missing tool, file or report section, an unparsed line, a crash, a time-out is never a pass, a zero or a silent skip). A new test case that fails stays in (listed in dv/known_failures.txt with its reason) and is never swapped for one that passes. A design is never made weaker so that a fault gets caught. Targets are the requirements' figures, never rewritten from results. Reports, comments and docs say what was run and what wasn't. Project files speak in the project's own terms: no file mentions milestones, issue numbers, sessions, helpers, people or other documents outside the repository; cite documents by title and section. Name no process or PDK except ASAP7. Commit no netlists, layouts, waveforms, logs or PDK files. Files taken from elsewhere go in dv/tests/fixtures with their source; inputs the project writes go in dv/tests/cases. Generated files are committed with their generator and say so. Mutant table (dv/mutants/mutants.tsv, deliberate test bugs): if you move a line a mutant row names (same text), update that row's file and line; if its text is gone, remove the row with `python3 dv/mutants/draw.py --remove ID` (line-gone) and draw a replacement with `python3 dv/mutants/draw.py` (it only adds rows); then run that row with dv/mutants/run.py (see its --help) and record the result. See doc/mutants.rst.

House style (from the requirements): prefix cfy_, _i/_o ports, _d/_q registers, packed structs and enums from packages, active-low asynchronous reset, assertion macros in each module (rtl/include/cfy_assert.svh: CFY_ASSERT, CFY_ASSERT_NEVER, CFY_COVER ...).

The RTL is hand-written (only a constant table may be generated) and formatted with Verible: one module per file, split past about 600 lines of logic; one port or statement per line; ports connected by name; named widths, fields and states. Control state is reset, and nothing relies on initial values. RAMs, clock gates and synchronizers sit behind wrappers. Handshakes, FIFOs and invariants carry concurrent assertions. Write the logic that would be taped out: pipelined for the stated clock (450 MHz on ASAP7, 2,222 ps, aim 333 ps slack), with no loop that searches a RAM, no divide operator on signals, and no one-request-at-a-time state machine where throughput is specified.

Style. The code and documents should read as if a chip team had written them for its members. Reuse the facts and identifiers of the repository, and phrase things afresh. Much of the code can go without comments. Roughly three quarters of the comments are bare labels, two to five words long and without a period, naming the step or group below. Explain only what an experienced engineer would not expect, such as a hazard, a workaround, a timing exception or an unusual value, and do it in a plain sentence or two that gives the action and then the reason. Routine lines need no defence, and a comment should not refer the reader to a brief, a plan or the spec. A file does not begin by summarizing its ports, timing, options, steps or tests. New names use whole words (loop indices, symbols and standard abbreviations are fine), and steps are separated by blank lines. Documents are brief, in complete and natural sentences, with the usual headings. They begin with the design, not with an outline of what follows, and cover normal operation ahead of special cases. Ports, registers and results go in tables. Any number or rule that verification needs is given, once, and common knowledge in the field is omitted. Avoid stringing facts along with dashes, colons or semicolons. A colon may introduce a list, and an example, unit or signal name may go in parentheses. Write ordinary engineering English, in which the passive voice is normal, as are "must", "can", "will", "note that", "because" and "to avoid". Choose the customary term (testbench, PDK, asserted, is placed, contains). Use possessives, "never", "every", "own", "exactly" and the pattern "X, so Y" sparingly. Make up no author, company, date, review or experiment, and put in no deliberate typo, dead code or fake TODO. In this team all source files carry one ruled banner, holding just the name of the file and a description of fewer than ten words. Major sections get ruled titles, and values are aligned in columns. The documents are written as a datasheet, with sections numbered and each table introduced by a sentence.

Before you report: `make lint` (and `make elab` if you changed RTL) pass in your worktree, the tests you touched pass (or fail as listed known failures with reasons), `verible-verilog-format --inplace` on RTL files you changed (check the repository's formatting convention first, e.g. whether files are already in Verible's default format; don't reformat files you don't own), and everything is committed on your branch. Your final message is your report: what you changed (files, commits), what you ran and its results with figures, what you did not do, and every weakness or doubt you found. Keep it under 600 words.
