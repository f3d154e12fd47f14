// FPU unit test against Berkeley SoftFloat (paths relative to the repository root).
// SoftFloat comes from Spike's libriscv.so in the Python environment $ELM_VENV (default
// /opt/elm-venv); the make variable is expanded when the simulator is linked.
+incdir+dv/unit/fpu
-CFLAGS
"-I$(or $(ELM_VENV),/opt/elm-venv)/lib/python3.11/site-packages/riscv/data/include/softfloat"
-LDFLAGS
"-Wl,-rpath,$(or $(ELM_VENV),/opt/elm-venv)/lib/python3.11/site-packages/riscv/data/lib"
-LDFLAGS
"$(or $(ELM_VENV),/opt/elm-venv)/lib/python3.11/site-packages/riscv/data/lib/libriscv.so"
// Design
rtl/pkg/elm_cfg_pkg.sv
rtl/pkg/elm_pkg.sv
-f rtl/common/tech/generic/tech.f
-f rtl/common/common.f
-f rtl/fpu/fpu.f
// Testbench
dv/unit/fpu/softfloat_dpi.c
dv/unit/fpu/elm_fpu_tb_pkg.sv
dv/unit/fpu/tb_elm_fpu.sv
