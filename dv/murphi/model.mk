# Murphi models of the gather, return and abort protocol (make model, outside CI)

MURPHI_MODELS := gather_protocol release_pipeline
MURPHI_BUILD := $(BUILD)/murphi

.PHONY: model $(addprefix model-,$(MURPHI_MODELS))

model: $(addprefix model-,$(MURPHI_MODELS))

$(addprefix model-,$(MURPHI_MODELS)): model-%:
	@mkdir -p $(MURPHI_BUILD)
	@command -v rumur > /dev/null || apt-get install -y -qq rumur > /dev/null
	@echo "model: $* generating the checker"
	@rumur dv/murphi/$*.m --threads 2 --output $(MURPHI_BUILD)/$*.c
	@cc -O2 -mcx16 -o $(MURPHI_BUILD)/$* $(MURPHI_BUILD)/$*.c -lpthread
	@echo "model: $* exploring"
	@$(MURPHI_BUILD)/$* > $(MURPHI_BUILD)/$*.log 2>&1; status=$$?; \
	  grep -A2 "^Status" $(MURPHI_BUILD)/$*.log | tail -1; \
	  grep "states, .* rules fired" $(MURPHI_BUILD)/$*.log; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(MURPHI_BUILD)/$*.log; then \
	    echo "FAIL: model $* (see $(MURPHI_BUILD)/$*.log)"; exit 1; \
	  fi
	@echo "PASS: model $*"
