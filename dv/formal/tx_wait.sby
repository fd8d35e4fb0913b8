# An express start reaches the wire within the express wait allowance, on
# selection and the MAC merge with the harness of omp_tx_formal. The link runs
# at 10 Gb/s with its clock enable held high, two classes are active with the
# gate list off, and the minimum frame and the fragment step are 8 bytes, which
# makes the allowance 20 enables at addFragSize 0 and 26 at 3. Frames are 4 to
# 200 bytes. cover reaches an express start given while the preemptable MAC
# holds a frame at step 10, so a wait can overrun no sooner than step 31 at
# addFragSize 0 and step 37 at 3, and bmc runs through step 37.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 38
cover: mode cover
cover: depth 24
timeout 1500

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -G SpeedCode=2 -G CeHigh=1 -G CfgMinFrameBytes=8 -G CfgFragStepBytes=8 -G CheckGate=0 -G ActiveClasses=2 -G GateList=0 -G MinLen=4 -G MaxLen=200 omp_pkg.sv omp_fifo.sv omp_crc32.sv omp_tx_sel.sv omp_xgmii_enc.sv omp_mm_frag.sv omp_mm_verify.sv omp_mm_tx.sv omp_tx_props.sv omp_tx_formal.sv --top omp_tx_formal
prep -top omp_tx_formal
# Data, CRC and the abandon timer become free inputs. Data and CRC feed no
# control decision, and a free timer may abandon a suspended frame at any
# time, so the cut only widens what the design can do.
cutpoint w:u_mm_tx.word_crc w:u_mm_tx.look_data w:u_tx_sel.expired_q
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
