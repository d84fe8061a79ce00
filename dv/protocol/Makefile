# Link protocol models

BUILD ?= ../../build/model

.PHONY: all
all:
	./run_models.sh $(BUILD)
