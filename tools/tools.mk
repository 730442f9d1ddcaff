# Tool commands

TOOL_COMMANDS := verilator slang verible-verilog-format gatesyn poppy laypnr eqcheck

# Lint, $(call lint_verilator,TOP,LISTS,WAIVERS) and $(call lint_slang,TOP,LISTS)
lint_verilator = verilator --lint-only -Wall --top-module $(1) $(addprefix -F ,$(2)) $(3)
lint_slang = slang -q -Werror --top $(1) $(addprefix -F ,$(2))

# Synthesis lint with the macros as black boxes, $(call synth_lint,TOP,LIST,MACRO_MODELS)
synth_lint = gatesyn lint --top $(1) --rules chip --no-latches \
  $(foreach model,$(3),--ours $(model) --blackbox $(basename $(notdir $(model)))) -F $(2)

# Simulation with assertions on, $(call sim_run,TOP,LIST,SEED,RANDOM_START_MODULES). Each run keeps to
# one thread, because make already runs one job per core and poppy's own threads cost more processor
# time than they save.
sim_run = poppy sim --threads 1 --build-threads 1 --timescale 1ns/1ps --seed $(3) --top $(1) -F $(2) \
  $(if $(4),--two-state=random:$(3) $(addprefix --two-state-module ,$(4)))

# Murphi models, $(call model_gen,MODEL,C_FILE) and $(call model_cc,C_FILE,BINARY)
model_gen = rumur --output $(2) $(1)
model_cc = cc -O2 -mcx16 -o $(2) $(1) -lpthread

# Formatting
format_files = verible-verilog-format --inplace $(1)
format_check = verible-verilog-format --verify --inplace $(1)
