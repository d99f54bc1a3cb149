# PROTOCOL MODELS
# Each run checks one model at one size. A size overrides constants of the
# model file, and check.sh fails if an override matches no constant. A run
# with an expected error passes only if the model stops on that error.
PX_MODEL_DIR := $(BUILD)/px/murphi
PX_MODEL_THREADS ?= 2
PX_MODEL_TIMEOUT ?= 300

PX_MODEL_RUNS := buffer-window buffer-wide buffer-triggers buffer-lost buffer-groups \
	pipeline-window pipeline-wide \
	buffer-short-latency pipeline-short-latency pipeline-slow-count pipeline-free-row-late

PX_MODEL_FILE_buffer-window := sl_px_buffer.m
PX_MODEL_SIZE_buffer-window :=
PX_MODEL_FILE_buffer-wide := sl_px_buffer.m
PX_MODEL_SIZE_buffer-wide := DRAIN=1 WINDOW=2 LATENCY=6 ARRIVALS=1
PX_MODEL_FILE_buffer-triggers := sl_px_buffer.m
PX_MODEL_SIZE_buffer-triggers := SLOTS=1 DRAIN=0 LATENCY=4 ARRIVALS=1 RUNS=2 RUN_MAX=2 EVENT_MOD=4
PX_MODEL_FILE_buffer-lost := sl_px_buffer.m
PX_MODEL_SIZE_buffer-lost := SLOTS=3 DRAIN=0 LATENCY=4 LOST_FLAGS=1
PX_MODEL_FILE_buffer-groups := sl_px_buffer.m
PX_MODEL_SIZE_buffer-groups := GROUPS=2 SLOTS=2 DRAIN=0 LATENCY=4 ARRIVALS=1
PX_MODEL_FILE_pipeline-window := sl_px_pipeline.m
PX_MODEL_SIZE_pipeline-window :=
PX_MODEL_FILE_pipeline-wide := sl_px_pipeline.m
PX_MODEL_SIZE_pipeline-wide := SLOTS=2 DRAIN=0 WINDOW=2 LATENCY=5

# COUNTEREXAMPLES
PX_MODEL_FILE_buffer-short-latency := sl_px_buffer.m
PX_MODEL_SIZE_buffer-short-latency := LATENCY=2
PX_MODEL_EXPECT_buffer-short-latency := record read before it was written
PX_MODEL_FILE_pipeline-short-latency := sl_px_pipeline.m
PX_MODEL_SIZE_pipeline-short-latency := SLOTS=2 LATENCY=1
PX_MODEL_EXPECT_pipeline-short-latency := table row read before its closing write
PX_MODEL_FILE_pipeline-slow-count := sl_px_pipeline.m
PX_MODEL_SIZE_pipeline-slow-count := SLOTS=2 COUNT_DELAY=4
PX_MODEL_EXPECT_pipeline-slow-count := count read before a record of its crossing was counted
PX_MODEL_FILE_pipeline-free-row-late := sl_px_pipeline.m
PX_MODEL_SIZE_pipeline-free-row-late := SLOTS=2 FREE_ROW_CYCLE=-1
PX_MODEL_EXPECT_pipeline-free-row-late := free pointer moved backwards

.PHONY: model px-rumur $(addprefix model-,$(PX_MODEL_RUNS))

model: $(addprefix model-,$(PX_MODEL_RUNS))

# rumur comes from the Debian archive.
px-rumur:
	@command -v rumur > /dev/null 2>&1 || { apt-get update -qq && apt-get install -y -qq rumur > /dev/null; } \
		|| { echo "rumur is missing and could not be installed"; exit 1; }
	@command -v rumur > /dev/null 2>&1 || { echo "rumur is missing"; exit 1; }

$(addprefix model-,$(PX_MODEL_RUNS)): model-%: px-rumur
	@EXPECT="$(PX_MODEL_EXPECT_$*)" dv/px/murphi/check.sh dv/px/murphi/$(PX_MODEL_FILE_$*) $* \
		$(PX_MODEL_DIR) $(PX_MODEL_THREADS) $(PX_MODEL_TIMEOUT) $(PX_MODEL_SIZE_$*)
