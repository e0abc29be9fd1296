[tasks]
lane
unit

[options]
lane: mode bmc
lane: depth 8
unit: mode bmc
unit: depth 8

[engines]
smtbmc bitwuzla

[script]
lane: read_slang -I . --top bw_mpu_lane_formal bw_mpu_lane.v bw_mpu_lane_formal.sv
lane: prep -top bw_mpu_lane_formal
unit: read_slang -I . --top bw_mpu_formal bw_fifo.v bw_ram_1r1w.v bw_mpu_lane.v bw_mpu.v bw_mpu_formal.sv
unit: prep -top bw_mpu_formal

[files]
../rtl/bw_defs.vh
../rtl/bw_fifo.v
../rtl/bw_ram_1r1w.v
../rtl/bw_mpu_lane.v
../rtl/bw_mpu.v
bw_mpu_formal.sv
bw_mpu_lane_formal.sv
