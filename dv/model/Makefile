# Protocol models

MODELS  := page_protocol staging_pipeline staging_commit
OUT     := ../../build/model
CFLAGS  := -O2 -mcx16
LIMIT_S := 300

.PHONY: all faults $(MODELS)

all: $(MODELS)

# Generate, build and run each model; a run must end with no error found
$(MODELS):
	@mkdir -p $(OUT)
	@echo "model: $@"
	rumur --deadlock-detection stuck $@.m --output $(OUT)/$@.c
	$(CC) $(CFLAGS) -o $(OUT)/$@ $(OUT)/$@.c -lpthread
	timeout $(LIMIT_S) $(OUT)/$@ > $(OUT)/$@.log 2>&1; status=$$?; \
	  grep -E "No error found|states,|cover" $(OUT)/$@.log | grep -v explored; \
	  [ $$status -eq 0 ] && grep -q "No error found" $(OUT)/$@.log

# Run the deliberate faults of faults.tsv on copies of the commit model; each must be caught
faults:
	./faults.sh
