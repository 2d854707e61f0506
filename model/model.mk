# Murphi models of the reorder engine, run outside CI
MODEL_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
MODEL_OUT ?= build/model
MODELS := reorder_msg reorder_pipe

.PHONY: model
model: $(addprefix $(MODEL_OUT)/,$(addsuffix .log,$(MODELS)))

$(MODEL_OUT)/%.log: $(MODEL_DIR)%.m
	@mkdir -p $(MODEL_OUT)
	@echo "model: generating $*"
	rumur --deadlock-detection stuck --output $(MODEL_OUT)/$*.c $<
	gcc -O2 -mcx16 -o $(MODEL_OUT)/$* $(MODEL_OUT)/$*.c -lpthread
	@echo "model: checking $*"
	timeout 300 $(MODEL_OUT)/$* --threads 2 >$@ 2>&1 || { tail -20 $@; exit 1; }
	@grep -A3 "Status" $@
