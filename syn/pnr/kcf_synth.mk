# =============================================================================
# kcf_synth.mk
# Layout run of the pulse synthesis
# =============================================================================

# The sine table of the oscillator is read as two constant memories of
# 2048 x 17 bits. They have no write port and are built from logic, as in the
# synthesis flow, so the memory check of the flow is raised above them.
export SYNTH_MEMORY_MAX_BITS = 34816
