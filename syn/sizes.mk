# Reduced sizes for the unit-by-unit layout

# The full sizes are the package defaults. A unit of more than 40,000 cells
# is laid out with the sizes below, which keep every port at its full width.
# The top's layout build (make lint-layout, the layout tests) takes the same
# values, so that what is laid out is also simulated.
LAYOUT_QUEUES := 9
LAYOUT_TAGS := 256
LAYOUT_NAMESPACES := 4
LAYOUT_VECTORS := 9
LAYOUT_SLOTS := 16
LAYOUT_RD_TAGS := 16
LAYOUT_WALK_LANES := 1
LAYOUT_SCHED_CONTEXTS := 32
LAYOUT_TRK_ENTRIES := 8
LAYOUT_TRK_SETS := 16

# Depths that no size follows
# The arbiter's fetches may hold at most half of the host read tags
LAYOUT_ARB_ENTRIES := 8
# The buffer keeps 8 data banks, so that each one fills a 256-row macro
LAYOUT_BUF_BANKS := 8
LAYOUT_WALK_EXT_DEPTH := 4
LAYOUT_WALK_UNIT_DEPTH := 2
# The park keeps four entries a slot, enough for its entry store to stay on a macro
LAYOUT_DMA_PARK_ENTRIES := 64
LAYOUT_TRK_PARK_DEPTH := 8
LAYOUT_TRK_MISS_IDS := 8
LAYOUT_TRK_WAIT_DEPTH := 4

# Top parameters of the reduced-size build, as NAME=VALUE
BNV_LAYOUT_TOP_PARAMS := QUEUES=$(LAYOUT_QUEUES) TAGS=$(LAYOUT_TAGS) \
  NAMESPACES=$(LAYOUT_NAMESPACES) VECTORS=$(LAYOUT_VECTORS) SLOTS=$(LAYOUT_SLOTS) \
  RD_TAGS=$(LAYOUT_RD_TAGS) WALK_LANES=$(LAYOUT_WALK_LANES) \
  SCHED_CONTEXTS=$(LAYOUT_SCHED_CONTEXTS) TRK_ENTRIES=$(LAYOUT_TRK_ENTRIES) \
  TRK_SETS=$(LAYOUT_TRK_SETS) ARB_ENTRIES=$(LAYOUT_ARB_ENTRIES) \
  BUF_BANKS=$(LAYOUT_BUF_BANKS) WALK_EXT_DEPTH=$(LAYOUT_WALK_EXT_DEPTH) \
  WALK_UNIT_DEPTH=$(LAYOUT_WALK_UNIT_DEPTH) DMA_PARK_ENTRIES=$(LAYOUT_DMA_PARK_ENTRIES) \
  TRK_PARK_DEPTH=$(LAYOUT_TRK_PARK_DEPTH) TRK_MISS_IDS=$(LAYOUT_TRK_MISS_IDS) \
  TRK_WAIT_DEPTH=$(LAYOUT_TRK_WAIT_DEPTH)

# Parameters of each unit laid out at a reduced size, as NAME VALUE pairs
BNV_LAYOUT_PARAMS_bnv_sq_arb := QUEUES $(LAYOUT_QUEUES) TAGS $(LAYOUT_TAGS) \
  ENTRIES $(LAYOUT_ARB_ENTRIES)

BNV_LAYOUT_PARAMS_bnv_cmd_table := QUEUES $(LAYOUT_QUEUES) TAGS $(LAYOUT_TAGS) \
  NAMESPACES $(LAYOUT_NAMESPACES)

BNV_LAYOUT_PARAMS_bnv_cpl_engine := QUEUES $(LAYOUT_QUEUES) VECTORS $(LAYOUT_VECTORS)

BNV_LAYOUT_PARAMS_bnv_data_buf := SLOTS $(LAYOUT_SLOTS) BANKS $(LAYOUT_BUF_BANKS)

BNV_LAYOUT_PARAMS_bnv_walker := LANES $(LAYOUT_WALK_LANES) TAGS $(LAYOUT_TAGS) \
  EXT_DEPTH $(LAYOUT_WALK_EXT_DEPTH) UNIT_DEPTH $(LAYOUT_WALK_UNIT_DEPTH)

BNV_LAYOUT_PARAMS_bnv_host_dma := SLOTS $(LAYOUT_SLOTS) RD_TAGS $(LAYOUT_RD_TAGS) \
  PARK_ENTRIES $(LAYOUT_DMA_PARK_ENTRIES)

# The DMA engine's parts, laid out one by one with the engine's sizes
BNV_LAYOUT_PARAMS_bnv_dma_rd := RD_TAGS $(LAYOUT_RD_TAGS)
BNV_LAYOUT_PARAMS_bnv_dma_place := SLOTS $(LAYOUT_SLOTS) RD_TAGS $(LAYOUT_RD_TAGS)
BNV_LAYOUT_PARAMS_bnv_dma_park := SLOTS $(LAYOUT_SLOTS) ENTRIES $(LAYOUT_DMA_PARK_ENTRIES)

# The scheduler with its protection engine comes to 61,257 cells at these
# sizes, so it is laid out without the engine, and its three modules that
# change with the engine are laid out again with it. Every other module is
# kept whole in synthesis and sees the protection flag only at its ports.
BNV_LAYOUT_PARAMS_bnv_be_sched := QUEUES $(LAYOUT_QUEUES) SLOTS $(LAYOUT_SLOTS) \
  CONTEXTS $(LAYOUT_SCHED_CONTEXTS) PI_EN 0
BNV_LAYOUT_PARAMS_bnv_be_rd_path := SLOTS $(LAYOUT_SLOTS) PI_EN 1
BNV_LAYOUT_PARAMS_bnv_be_wr_path := SLOTS $(LAYOUT_SLOTS) PI_EN 1
BNV_LAYOUT_PARAMS_bnv_sched_lookahead := PI_EN 1 DEPTH $(LAYOUT_SLOTS)
# The scheduler's command splitter and contexts, also laid out alone
BNV_LAYOUT_PARAMS_bnv_sched_ctl := QUEUES $(LAYOUT_QUEUES) CONTEXTS $(LAYOUT_SCHED_CONTEXTS)

BNV_LAYOUT_PARAMS_bnv_alloc_tracker := NAMESPACES $(LAYOUT_NAMESPACES) \
  ENTRIES $(LAYOUT_TRK_ENTRIES) SETS $(LAYOUT_TRK_SETS) PARK_DEPTH $(LAYOUT_TRK_PARK_DEPTH) \
  MISS_IDS $(LAYOUT_TRK_MISS_IDS) WAIT_DEPTH $(LAYOUT_TRK_WAIT_DEPTH)

# The tracker stays past the limit at these sizes, so it is laid out as its
# parts, each with the sizes that the tracker passes it. PARK_W is the width
# of a park slot number, the base-2 logarithm of LAYOUT_TRK_PARK_DEPTH.
LAYOUT_TRK_PARK_W := 3
BNV_LAYOUT_PARAMS_bnv_trk_fmt := NAMESPACES $(LAYOUT_NAMESPACES)
BNV_LAYOUT_PARAMS_bnv_trk_pipe := ENTRIES $(LAYOUT_TRK_ENTRIES)
BNV_LAYOUT_PARAMS_bnv_trk_queue := WAIT_DEPTH $(LAYOUT_TRK_WAIT_DEPTH)
BNV_LAYOUT_PARAMS_bnv_trk_decide := SETS $(LAYOUT_TRK_SETS) PARK_W $(LAYOUT_TRK_PARK_W)
BNV_LAYOUT_PARAMS_bnv_trk_tags := SETS $(LAYOUT_TRK_SETS) PARK_W $(LAYOUT_TRK_PARK_W)
BNV_LAYOUT_PARAMS_bnv_trk_park := DEPTH $(LAYOUT_TRK_PARK_DEPTH) SETS $(LAYOUT_TRK_SETS)
BNV_LAYOUT_PARAMS_bnv_trk_miss := IDS $(LAYOUT_TRK_MISS_IDS) SETS $(LAYOUT_TRK_SETS)
BNV_LAYOUT_PARAMS_bnv_trk_fill := SETS $(LAYOUT_TRK_SETS)
BNV_LAYOUT_PARAMS_bnv_trk_lines := SETS $(LAYOUT_TRK_SETS)
BNV_LAYOUT_PARAMS_bnv_trk_flush := SETS $(LAYOUT_TRK_SETS)

BNV_LAYOUT_PARAMS_bnv_top := $(subst =, ,$(BNV_LAYOUT_TOP_PARAMS))
