# Standalone use of syn.mk (make -C syn synth)
include syn.mk
