# Synthesis-tool reading of the whole design: no latch, loop, undriven or multiply driven net
# The RAM wrappers are read on their macro path, as synthesis builds them. The macro models are
# trusted files (--ours): read, so the macro instances resolve, but not judged as design RTL.
ELAB_TOOLS := gatesyn
ELAB_MACRO_MODELS := $(addprefix rtl/common/models/,$(filter %.sv,$(shell cat rtl/common/models/models.f)))
elab_command = gatesyn lint --top blx_ofdm_rx --rules chip --no-latches -D BLX_USE_MACROS \
  $(addprefix --ours ,$(ELAB_MACRO_MODELS)) -f $(1)
# The same reading of one module alone. Arguments: top module, source files and lists.
elab_unit_command = gatesyn lint --top $(1) --rules chip --no-latches -D BLX_USE_MACROS \
  $(addprefix --ours ,$(ELAB_MACRO_MODELS)) $(2)
