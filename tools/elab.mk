# Synthesis-tool reading of the whole design: no latch, loop, undriven or multiply driven net
ELAB_TOOLS := gatesyn
elab_command = gatesyn lint --top blx_ofdm_rx --rules chip --no-latches -f $(1)
