# -----------------------------------------------------------------------------
# unit.mk
# Reference model self-test and decoder comparison
# -----------------------------------------------------------------------------
MODEL_DIR      := dv/model
MODEL_OUT      := $(BUILD)/model
MODEL_SRC      := $(filter-out $(MODEL_DIR)/test_% $(MODEL_DIR)/pav_model_cli.cpp,$(wildcard $(MODEL_DIR)/*.cpp))
MODEL_OBJ      := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_OUT)/obj/%.o,$(MODEL_SRC))
MODEL_HDR      := $(wildcard $(MODEL_DIR)/*.h)
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(MODEL_DIR)

.PHONY: test-model test-model-ffmpeg test-model-ffmpeg-cabac test-model-rate

$(MODEL_OUT)/obj/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HDR)
	mkdir -p $(@D)
	$(CXX) $(MODEL_CXXFLAGS) -c -o $@ $<

$(addprefix $(MODEL_OUT)/,test_kernels test_search test_cabac test_ffmpeg pav_model_cli): $(MODEL_OUT)/%: $(MODEL_DIR)/%.cpp $(MODEL_OBJ) $(MODEL_HDR)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $< $(MODEL_OBJ)

test-model: $(MODEL_OUT)/test_kernels $(MODEL_OUT)/test_search $(MODEL_OUT)/test_cabac
	$(MODEL_OUT)/test_kernels
	$(MODEL_OUT)/test_search
	$(MODEL_OUT)/test_cabac

# Reconstruction against the source on sequences of dv/tests/cases
FIDELITY_CASES := testsrc_352x288 mandelbrot_352x288 smptebars_250x134 pan_302x170 skipintra_320x192 \
                  directions_208x96

$(MODEL_OUT)/test_fidelity: $(MODEL_DIR)/test_fidelity.cpp $(MODEL_OBJ) $(MODEL_HDR)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $< $(MODEL_OBJ)

test-model-ffmpeg: $(MODEL_OUT)/test_ffmpeg $(MODEL_OUT)/pav_model_cli $(MODEL_OUT)/test_fidelity \
                   $(MODEL_DIR)/known_failures.tsv $(addprefix $(BUILD)/cases/,$(addsuffix .nv12,$(FIDELITY_CASES)))
	mkdir -p $(MODEL_OUT)/streams
	$< $(MODEL_OUT)/streams $(MODEL_OUT)/pav_model_cli $(MODEL_DIR)/known_failures.tsv
	$(MODEL_OUT)/test_fidelity $(BUILD)/cases $(MODEL_DIR)/known_failures.tsv

test-model-ffmpeg-cabac: $(MODEL_OUT)/test_ffmpeg $(MODEL_OUT)/pav_model_cli $(MODEL_DIR)/known_failures.tsv
	mkdir -p $(MODEL_OUT)/streams
	$< $(MODEL_OUT)/streams $(MODEL_OUT)/pav_model_cli $(MODEL_DIR)/known_failures.tsv cabac

# CBR windows and CPB bounds on sequences of dv/tests/cases
RATE_CASES := pan_320x240 bars_after_pan_320x240 detail_after_static_320x240 rc_detail_cut_320x240

$(MODEL_OUT)/test_rate: $(MODEL_DIR)/test_rate.cpp $(MODEL_OBJ) $(MODEL_HDR)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ $< $(MODEL_OBJ)

test-model-rate: $(MODEL_OUT)/test_rate $(MODEL_DIR)/known_failures.tsv \
                 $(addprefix $(BUILD)/cases/,$(addsuffix .nv12,$(RATE_CASES)))
	$< $(BUILD)/cases $(MODEL_DIR)/known_failures.tsv
