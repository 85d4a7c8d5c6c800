[tasks]
prove default
cover default
jobs

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 56
jobs: mode cover
jobs: depth 165
prove: timeout 600
cover: timeout 900
jobs: timeout 14400

[engines]
smtbmc yices

[script]
prove: read_slang -DINVARIANTS itz_fft_addr.v itz_fft_ctrl.v itz_fft_hazard_fv.sv --top itz_fft_hazard_fv
cover: read_slang itz_fft_addr.v itz_fft_ctrl.v itz_fft_hazard_fv.sv --top itz_fft_hazard_fv
jobs: read_slang -DJOB_COVERS itz_fft_addr.v itz_fft_ctrl.v itz_fft_hazard_fv.sv --top itz_fft_hazard_fv
prep -top itz_fft_hazard_fv
memory_map

[files]
../../../rtl/fft/itz_fft_addr.v
../../../rtl/fft/itz_fft_ctrl.v
itz_fft_hazard_fv.sv
