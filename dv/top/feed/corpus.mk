# frame corpora of the feed tests, built by scapy before any run that reads them
CORPUS_DIR := $(BUILD)/corpus
FEED_CORPUS_TESTS := feed_arb_target:arb feed_arb_joint:arb feed_msgs:msgs feed_corrupt:corrupt feed_forged:forged \
  feed_session:session feed_dr01:dr01

$(CORPUS_DIR)/%.txt: dv/scripts/gen_corpus.py
	@mkdir -p $(CORPUS_DIR)
	python3 dv/scripts/gen_corpus.py $(CORPUS_DIR) $*

.PHONY: corpus
corpus: $(foreach pair,$(FEED_CORPUS_TESTS),$(CORPUS_DIR)/$(lastword $(subst :, ,$(pair))).txt)

# each run of a feed test depends on its corpus, in both simulators' run folders
feed_corpus_runs = $(foreach seed,$($(1)_SEEDS),$(BUILD)/test/$(1)/$(seed)/result $(BUILD)/vtest/$(1)/$(seed)/result)
$(foreach pair,$(FEED_CORPUS_TESTS),\
  $(eval $(call feed_corpus_runs,$(firstword $(subst :, ,$(pair)))): \
    $(CORPUS_DIR)/$(lastword $(subst :, ,$(pair))).txt))
