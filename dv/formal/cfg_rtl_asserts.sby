[tasks]
irq
sequencer

[options]
mode prove
irq: depth 3
sequencer: depth 3

[engines]
smtbmc yices

[script]
# Undefine SYNTHESIS, which read_slang defines by itself, to keep the RTL's own assertions
irq: read_slang -D FORMAL -D MNS_FLOP_TABLES -U SYNTHESIS --top mns_cfg_irq mns_pkg.sv mns_stage_pkg.sv mns_cfg_pkg.sv mns_cfg_irq.sv mns_reset_start.sv mns_cfg_irq_bind.sv
sequencer: read_slang -D FORMAL -D MNS_FLOP_TABLES -U SYNTHESIS --top mns_cfg_sequencer mns_pkg.sv mns_stage_pkg.sv mns_cfg_pkg.sv mns_cfg_sequencer.sv mns_cfg_sequencer_check.sv mns_cfg_sequencer_bind.sv
irq: prep -top mns_cfg_irq
sequencer: prep -top mns_cfg_sequencer
setundef -undriven -anyseq

[files]
irq: src/irq/mns_pkg.sv
sequencer: src/sequencer/mns_pkg.sv
src/mns_stage_pkg.sv
src/mns_cfg_pkg.sv
irq: src/mns_cfg_irq.sv
sequencer: src/mns_cfg_sequencer.sv
irq: mns_reset_start.sv
irq: mns_cfg_irq_bind.sv
sequencer: mns_cfg_sequencer_check.sv
sequencer: mns_cfg_sequencer_bind.sv
