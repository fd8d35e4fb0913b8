# No frame byte is taken from the wire while the gate of its class is closed,
# on selection and the MAC merge with the harness of omp_tx_formal at 10 Gb/s
# and the exact word rate of the link. bmc has the free harness with two
# classes, frames of 4 to 64 bytes, and a minimum frame and fragment step of 8
# bytes. cover pins one gate run of 52 ns and 12-byte frames. It reaches a
# gate close on a ready frame that does not fit, and at step 32 a preemptable
# frame that was cut for an express frame and is still suspended when its gate
# closes, and bmc runs through that step. verify replays, at the default
# sizes, one pinned schedule in which a verify mPacket slips in front of a
# preemptable frame (letting a verify mPacket out in the cycle a preemptable
# start arrives fails it at step 88).

[tasks]
bmc
cover
verify

[options]
bmc: mode bmc
bmc: depth 33
cover: mode cover
cover: depth 36
verify: mode bmc
verify: depth 95
timeout 1500

[engines]
bmc: abc bmc3
verify: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -D FORMAL -G SpeedCode=2 -G CfgMinFrameBytes=8 -G CfgFragStepBytes=8 -G CheckWait=0 -G ActiveClasses=2 -G MinLen=4 -G MaxLen=64 -G OpenNsWidth=8 omp_pkg.sv omp_fifo.sv omp_crc32.sv omp_tx_sel.sv omp_xgmii_enc.sv omp_mm_frag.sv omp_mm_verify.sv omp_mm_tx.sv omp_tx_props.sv omp_tx_formal.sv --top omp_tx_formal
cover: read_slang -D FORMAL -G SpeedCode=2 -G CfgMinFrameBytes=8 -G CfgFragStepBytes=8 -G CheckWait=0 -G ActiveClasses=2 -G MinLen=4 -G MaxLen=12 -G OpenNsWidth=8 -G Witness=1 -G PinnedRun=1 -G RunStart=0 -G RunNs=52 omp_pkg.sv omp_fifo.sv omp_crc32.sv omp_tx_sel.sv omp_xgmii_enc.sv omp_mm_frag.sv omp_mm_verify.sv omp_mm_tx.sv omp_tx_props.sv omp_tx_formal.sv --top omp_tx_formal
verify: read_slang -D FORMAL -G SpeedCode=2 -G CheckWait=0 -G ActiveClasses=1 -G MinLen=60 -G MaxLen=60 -G OpenNsWidth=8 -G CyclesPerMs=12 -G FocusVerify=1 -G PinnedRun=1 -G RunStart=36 -G Phase=0 omp_pkg.sv omp_fifo.sv omp_crc32.sv omp_tx_sel.sv omp_xgmii_enc.sv omp_mm_frag.sv omp_mm_verify.sv omp_mm_tx.sv omp_tx_props.sv omp_tx_formal.sv --top omp_tx_formal
prep -top omp_tx_formal
# Data, CRC and the abandon timer become free inputs. Data and CRC feed no
# control decision, and a free timer may abandon a suspended frame at any
# time, so the cut only widens what the design can do.
cutpoint w:u_mm_tx.word_crc w:u_mm_tx.look_data w:u_tx_sel.expired_q
# Tie the inputs that the verify assumptions pin to those constants, and
# release reset after the first cycle. As assumptions they leave abc a full
# circuit per step and the run ends undecided at 600 s. As constants it folds
# to a few seconds. A later reset release only shifts the same trace.
verify: delete -input w:rst_ni w:preemptable_i w:preempt_enable_i w:verify_disable_i w:verify_time_ms_i w:chan_offer_i w:chan_dry_i w:hold_i w:restarting_i w:changed_i w:restarted_i w:endless_i w:chan_data_i w:ce_phase_i w:head_valid_i w:head_len_i
verify: cd omp_tx_formal
verify: connect -set rst_ni past_q
verify: connect -set preemptable_i 8'b00000001
verify: connect -set preempt_enable_i 1'b1
verify: connect -set verify_disable_i 1'b0
verify: connect -set verify_time_ms_i 8'd3
verify: connect -set chan_offer_i 2'b11
verify: connect -set chan_dry_i 2'b00
verify: connect -set hold_i 1'b0
verify: connect -set restarting_i 1'b0
verify: connect -set changed_i 1'b0
verify: connect -set restarted_i 1'b0
verify: connect -set endless_i 8'b0
verify: connect -set chan_data_i 64'b0
verify: connect -set ce_phase_i 13'b0
verify: connect -set head_valid_i 8'b00000001
# Eight heads of 60 bytes
verify: connect -set head_len_i 88'b0000011110000000111100000001111000000011110000000111100000001111000000011110000000111100
verify: cd ..
memory_map
opt -fast
opt_clean

[files]
../../rtl/common/omp_pkg.sv
../../rtl/common/omp_fifo.sv
../../rtl/common/omp_crc32.sv
../../rtl/tx/omp_tx_sel.sv
../../rtl/tx/omp_xgmii_enc.sv
../../rtl/tx/omp_mm_frag.sv
../../rtl/tx/omp_mm_verify.sv
../../rtl/tx/omp_mm_tx.sv
omp_tx_props.sv
omp_tx_formal.sv
