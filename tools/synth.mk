# Synthesis commands, included by the Makefile after tools.mk

include syn/platform.mk

SYNTH ?= gatesyn
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_SDC ?= syn/vol.sdc
# Two threads keep a shared machine usable. The netlist is the same at any count.
SYNTH_THREADS ?= 2
SYNTH_PATHS ?= 20

# Nets above this fan-out are traced back to their source, and the widest are listed
SYNTH_FANOUT ?= 64
SYNTH_FANOUT_NETS ?= 40

# Largest array built from registers, the tool's default. Larger stores sit
# behind the RAM wrappers, which place macros above this size.
SYNTH_MEMORY_BITS ?= 4096

# Lines of the log that the console shows
SYNTH_SHOW := '^(synth:|ERROR|Note: \[FLOW-04[0-2]|cells |registers |area |worst slack)'

# Synthesize one top into its own folder with the RAM macros selected, with the
# script arguments of the fourth word list, keep the whole log there and fail
# when the synthesis fails
#   $(call synth_exec,TOP,FILELIST,OUTDIR,ARGUMENTS)
synth_exec = mkdir -p $(3) && \
	( $(SYNTH) $(SYNTH_SCRIPT) top=$(1) flist=$(2) out=$(3) sdc=$(SYNTH_SDC) $(4) \
		threads=$(SYNTH_THREADS) paths=$(SYNTH_PATHS) memory_bits=$(SYNTH_MEMORY_BITS) defines=VOL_RAM_MACROS \
		fanout=$(SYNTH_FANOUT) \
		libs="$(SLOW_CORNER_LIBS) $(ADDITIONAL_LIBS)" \
		lefs="$(TECH_LEF) $(CELL_LEFS) $(ADDITIONAL_LEFS)" \
		dont_use="$(DONT_USE_CELLS)"; echo $$? > $(3)/exit ) 2>&1 | \
	tee $(3)/synth.log | grep -E $(SYNTH_SHOW); \
	test "$$(cat $(3)/exit)" = 0

# Synthesize one top. A fourth argument names a folder for the inner stages,
# which guide the equivalence check, and a fifth sets parameters of the top as
# NAME=VALUE words.
#   $(call synth_run,TOP,FILELIST,OUTDIR[,STAGES[,PARAMETERS]])
synth_run = { $(if $(4),rm -rf $(4) &&) $(call synth_exec,$(1),$(2),$(3),$(if $(4),stages=$(4)) $(if $(5),parameters="$(5)") fanout_nets=$(SYNTH_FANOUT_NETS)); }

synth_version = $(SYNTH) --version

# Print cells, registers by group, macros, area, slack and the widest nets of
# synthesized tops, and fail on a missing or unreadable report
#   $(call synth_summary,FOLDER,TOPS)
synth_summary = $(PYTHON) tools/synth_summary.py $(1) $(2)

# Synthesize the glue of a top around its units. Units named in BOXES stay
# black boxes, and units in KEPT are built as modules of their own with the
# ports of the text, for a netlist into which routed units are stitched.
#   $(call synth_glue,TOP,FILELIST,OUTDIR,BOXES,KEPT)
synth_glue = { $(call synth_exec,$(1),$(2),$(3),boxes="$(4)" keep="$(5)" fanout_nets=0); }

# Synthesize a top whose units named in BOXES stay black boxes, with the inner
# stages for the equivalence check and parameters of the top as NAME=VALUE words
#   $(call synth_boxed,TOP,FILELIST,OUTDIR,STAGES,PARAMETERS,BOXES)
synth_boxed = { rm -rf $(4) && $(call synth_exec,$(1),$(2),$(3),stages=$(4) $(if $(5),parameters="$(5)") boxes="$(6)" fanout_nets=0); }
