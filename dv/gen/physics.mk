# PHYSICS CASES
# Each case file is named after its seed and generated with the options below.
PHYSICS_GEN := dv/gen/tt_gen.py
PHYSICS_CASE_DIR := dv/tests/cases
PHYSICS_RUNS := physics_noise200 physics_accuracy
PHYSICS_CASES := physics_noise200 physics_accuracy occupancy_32_per_link occupancy_128_per_link \
  saturation_both_charges overlap_and_boundary physics_layers4 physics_layers8 occupancy_layers4_32 \
  physics_layers5 physics_layers7

CASE_physics_noise200 := --events 82 --tracks 10 --noise 200 --pt-min 2.0 --pt-power 1.5
CASE_physics_accuracy := --events 80 --tracks 6 --noise 10 --pt-min 1.0 --pt-power 1.5 --fe-pt-min 0.8 \
  --window-pt 1.0
CASE_occupancy_32_per_link := --events 24 --tracks 10 --noise 0 --fill-per-link 32
CASE_occupancy_128_per_link := --layers 8 --events 6 --tracks 16 --noise 0 --fill-per-link 128 --overfill 3 \
  --event-limit 16384
CASE_saturation_both_charges := --events 20 --tracks 8 --noise 20 --pt-min 0.27 --pt-max 0.6 --pt-power 1 \
  --fe-pt-min 0 --window-pt 0.27 --steer
CASE_overlap_and_boundary := --events 30 --tracks 12 --noise 30 --overlap
CASE_physics_layers4 := --layers 4 --events 40 --tracks 6 --noise 40
CASE_physics_layers8 := --layers 8 --events 40 --tracks 10 --noise 200 --pt-min 2.0 --pt-power 1.5
CASE_occupancy_layers4_32 := --layers 4 --segs-per-link 32 --buffer-events 8 --events 24 --tracks 8 --noise 0 \
  --fill-per-link 32
CASE_physics_layers5 := --layers 5 --segs-per-link 32 --buffer-events 8 --events 40 --tracks 8 --noise 60
CASE_physics_layers7 := --layers 7 --segs-per-link 32 --buffer-events 8 --events 40 --tracks 10 --noise 120 \
  --pt-min 2.0 --pt-power 1.5

.PHONY: physics physics-check cases

# The case tests write build/<test>.results, which the checker reads
physics:
	$(PYTHON) dv/run_tests.py --filter '^top_case_(physics_noise200|physics_accuracy)$$' $(TEST_ARGS)
	$(MAKE) --no-print-directory physics-check

physics-check:
	@status=0; for name in $(PHYSICS_RUNS); do \
	  $(PYTHON) dv/gen/tt_physics.py $(PHYSICS_CASE_DIR)/$$name.txt build/top_case_$$name.results || status=1; \
	done; exit $$status

define physics_case_rule
	$(PYTHON) $(PHYSICS_GEN) --seed-name $(1) $(CASE_$(1)) --out $(PHYSICS_CASE_DIR)/$(1).txt

endef

cases:
	$(foreach name,$(PHYSICS_CASES),$(call physics_case_rule,$(name)))

# THREE-SECTOR EXCHANGE CASE
RING_GEN := dv/gen/tt_ring.py
RING_CASES := exchange_ring exchange_ring_window exchange_ring_noise200 ring_heron ring_plover ring_noise200_wren \
  ring_noise200_l4_finch ring_noise200_l8_robin ring_crossing8_lark ring_loaded_dunlin
CASE_exchange_ring := --events 7 --tracks 3 --noise 40 --crossing 4 --dense-event 2 --late-event 4 --busy-event 3 \
  --limit-event 0 --open-event 6 --closing-event 5 --first-event 11259902
CASE_exchange_ring_window := --events 40 --tracks 3 --noise 40 --crossing 6 --first-event 16777200
CASE_exchange_ring_noise200 := --events 24 --tracks 10 --noise 200 --pt-min 2.0 --pt-power 1.5 --first-event 8000
CASE_ring_heron := --layers 4 --segs-per-link 16 --buffer-events 4 --events 12 --tracks 2 --noise 12 --crossing 2 \
  --dense-event 2 --late-event 4 --limit-event 0 --open-event 6 --closing-event 5
CASE_ring_plover := $(CASE_ring_heron)
CASE_ring_noise200_wren := --events 24 --tracks 10 --noise 200 --pt-min 2.0 --pt-power 1.5 --first-event 9000
CASE_ring_noise200_l4_finch := --layers 4 --segs-per-link 64 --buffer-events 16 --events 24 --tracks 10 --noise 200 \
  --pt-min 2.0 --pt-power 1.5 --first-event 8000
# EVENTS is 16 at eight layers, because with 32 the lane timeout of the planned lane cases runs into
# their next beats
CASE_ring_noise200_l8_robin := --layers 8 --buffer-events 16 --events 24 --tracks 10 --noise 200 --pt-min 2.0 \
  --pt-power 1.5 --first-event 8000
CASE_ring_crossing8_lark := --events 24 --tracks 10 --noise 200 --crossing 8 --pt-min 2.0 --pt-power 1.5 \
  --first-event 10000
# The small build holds 16 words per link, so the noise between the bands is thinned and the bands keep
# the occupancy of 200 noise segments per sector
CASE_ring_loaded_dunlin := --layers 4 --segs-per-link 16 --buffer-events 4 --events 48 --tracks 10 --noise 200 \
  --pt-min 2.0 --pt-power 1.5 --first-event 12280 --outer --thin-inner --commit-event 24

define ring_case_rule
	$(PYTHON) $(RING_GEN) --seed-name $(1) $(CASE_$(1)) --out $(PHYSICS_CASE_DIR)/$(1).txt

endef

cases: ring-cases

.PHONY: ring-cases
ring-cases:
	$(foreach name,$(RING_CASES),$(call ring_case_rule,$(name)))

# BAND WIDTH AND OCCUPANCY
# Needed band width per layer and the words within it, at 4, 6 and 8 layers, on the options of
# exchange_ring_noise200. The link capacity is 64 at every layer count, so that no noise word is
# past it.
BAND_ARGS := --seed-name exchange_ring_noise200 --tracks 10 --noise 200 --pt-min 2.0 --pt-power 1.5 \
  --segs-per-link 64 --buffer-events 16

.PHONY: band-width
band-width:
	$(PYTHON) dv/gen/tt_band.py $(BAND_ARGS)
