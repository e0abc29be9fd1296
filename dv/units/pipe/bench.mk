# Hand-off buffer alone
PIPE_FILES := rtl/bw_ram_1r1w.v rtl/bw_pipe_half.v rtl/bw_pipe.v

BENCHES += pipe
pipe_TOP    := bw_pipe
pipe_MODULE := test_pipe
pipe_DIR    := dv/units/pipe
pipe_FILES  := $(PIPE_FILES) dv/checkers/bw_pipe_checker.sv
pipe_RANDOM := 22

# Wrong accesses, so without the checker
BENCHES += pipe_refusal
pipe_refusal_TOP    := bw_pipe
pipe_refusal_MODULE := test_pipe_refusal
pipe_refusal_DIR    := dv/units/pipe
pipe_refusal_FILES  := $(PIPE_FILES)
pipe_refusal_RANDOM := 23
