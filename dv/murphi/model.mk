# Murphi models of the gather, return and abort protocol (make model, outside CI)

MURPHI_MODELS := gather_protocol release_pipeline
MURPHI_BUILD := $(BUILD)/murphi
MURPHI_SOURCE = $(if $(wildcard dv/murphi/$*.m),dv/murphi/$*.m,$(MURPHI_BUILD)/$*.m)

.PHONY: model model-liveness $(addprefix model-,$(MURPHI_MODELS) release_pipeline_liveness)

model: $(addprefix model-,$(MURPHI_MODELS))

# The pipeline model's liveness proof takes five to seven minutes, so make model leaves it out
model-liveness: model-release_pipeline_liveness

model-release_pipeline_liveness: $(MURPHI_BUILD)/release_pipeline_liveness.m

$(MURPHI_BUILD)/release_pipeline_liveness.m: dv/murphi/release_pipeline.m dv/murphi/pipeline_liveness.m
	@mkdir -p $(MURPHI_BUILD)
	@cat $^ > $@

$(addprefix model-,$(MURPHI_MODELS) release_pipeline_liveness): model-%:
	@mkdir -p $(MURPHI_BUILD)
	@command -v rumur > /dev/null || apt-get install -y -qq rumur > /dev/null
	@echo "model: $* generating the checker"
	@rumur $(MURPHI_SOURCE) --threads 2 --output $(MURPHI_BUILD)/$*.c
	@cc -O2 -mcx16 -o $(MURPHI_BUILD)/$* $(MURPHI_BUILD)/$*.c -lpthread
	@echo "model: $* exploring"
	@start=$$(date +%s); $(MURPHI_BUILD)/$* > $(MURPHI_BUILD)/$*.log 2>&1; status=$$?; \
	  echo "model: $* took $$(( $$(date +%s) - start )) s"; \
	  grep -A2 "^Status" $(MURPHI_BUILD)/$*.log | tail -1; \
	  grep "states, .* rules fired" $(MURPHI_BUILD)/$*.log; \
	  grep "^\s*cover" $(MURPHI_BUILD)/$*.log; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(MURPHI_BUILD)/$*.log; then \
	    echo "FAIL: model $* (see $(MURPHI_BUILD)/$*.log)"; exit 1; \
	  fi
	@echo "PASS: model $*"
