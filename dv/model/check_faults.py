#!/usr/bin/env python3
# =============================================================================
# check_faults.py
# Plants known faults in the Rumur models
# =============================================================================

import os
import pathlib
import subprocess
import sys

MODEL_DIR = pathlib.Path(__file__).resolve().parent
TIMEOUT_S = 600
THREADS = os.environ.get("MODEL_THREADS", "4")

# Each fault: model, name, original text, planted text, message expected
FAULTS = [
    ("cxs_activation", "stop_with_credit_out",
     "rx_phase() = DEACTIVATE & rx_out = 0",
     "rx_phase() = DEACTIVATE",
     'invariant "receiver STOP holds every credit" failed'),
    ("cxs_activation", "grant_in_activate_dropped",
     "tx_credit := tx_credit + (take_grant ? 1 : 0)",
     "tx_credit := tx_credit + ((take_grant & tx_phase() != ACTIVATE) ? 1 : 0)",
     'invariant "credits conserved" failed'),
    ("cxs_activation", "grant_meeting_send_lost",
     "tx_credit := tx_credit + (take_grant ? 1 : 0) - (action != IDLE ? 1 : 0);",
     "tx_credit := (action != IDLE) ? tx_credit - 1 : tx_credit + (take_grant ? 1 : 0);",
     'invariant "credits conserved" failed'),
    ("cxs_activation", "no_return_in_deactivate",
     "((tx_phase() = RUN | tx_phase() = DEACTIVATE) & tx_credit > 0)",
     "(tx_phase() = RUN & tx_credit > 0)",
     'liveness property "both sides reach RUN or STOP" violated'),
    ("cxs_activation", "stop_needs_link",
     "rx_phase() = DEACTIVATE & rx_out = 0",
     "rx_phase() = DEACTIVATE & rx_out = 0 & rx_link & rx_req_seen",
     'liveness property "both sides return to a quiet STOP" violated'),
    ("cxs_activation", "send_in_activate",
     "(action != SEND   | (tx_phase() = RUN & tx_credit > 0 & tx_data))",
     "(action != SEND   | ((tx_phase() = RUN | tx_phase() = ACTIVATE) & tx_credit > 0 & tx_data))",
     "flit sent outside RUN"),
    ("cxs_activation", "dropped_flit_keeps_credit",
     "rx_out := rx_out + (grant ? 1 : 0) - (take_item ? 1 : 0);",
     "rx_out := rx_out + (grant ? 1 : 0) - ((take_item & (rx_link | item != FLIT)) ? 1 : 0);",
     'invariant "credits conserved" failed'),
    ("cxs_activation", "request_in_deactivate",
     "  tx_phase() = STOP &\n  (!egress_policy |",
     "  (tx_phase() = STOP | tx_phase() = DEACTIVATE) &\n  (!egress_policy |",
     "CXSACTIVEREQ changed twice in flight"),
    ("go_back_n", "idle_by_half_window",
     "f.kind = IDLE | dist < RETRY_DEPTH then",
     "dist < SEQ_MOD / 2 then",
     "sequence classified as duplicate is not a duplicate"),
    ("go_back_n", "duplicate_taken_as_ahead",
     "f.kind = IDLE | dist < RETRY_DEPTH then",
     "f.kind = IDLE | dist <= RETRY_DEPTH then",
     "sequence classified ahead is not ahead"),
    ("go_back_n", "idle_keeps_discard",
     "        rx_discard     := false;\n        rx_nak_pending := false;\n",
     "        if f.kind = DATA then\n          rx_discard     := false;\n"
     "          rx_nak_pending := false;\n        endif;\n",
     'liveness property "every packet delivered and acknowledged" violated'),
    ("go_back_n", "empty_nak_counted",
     "        start_replay(tx_oldest);\n      endif;",
     "        start_replay(tx_oldest);\n"
     "      elsif b.nak & tx_no_progress < RETRAIN_LIMIT then\n"
     "        tx_no_progress := tx_no_progress + 1;\n      endif;",
     "retrain from replays on a link that sent no data"),
    ("go_back_n", "retrain_keeps_count",
     "  tx_no_progress := 0;\n  rx_nak_pending := false;",
     "  rx_nak_pending := false;",
     "retrain from replays without a corrupted flit"),
    ("go_back_n", "window_one_too_wide",
     "outstanding() < RETRY_DEPTH then",
     "outstanding() <= RETRY_DEPTH then",
     'invariant "retry window" failed'),
    ("go_back_n", "retrain_without_replay",
     "  if tx_oldest != tx_next then\n    start_replay(tx_oldest);\n  endif;\n\n  corrupted",
     "  corrupted",
     "retrain from replays without a corrupted flit"),
    ("selective_replay", "window_one_too_wide",
     "outstanding() < RETRY_DEPTH then",
     "outstanding() <= RETRY_DEPTH then",
     'invariant "retry window" failed'),
    ("selective_replay", "duplicate_held_as_ahead",
     "elsif offset < RETRY_DEPTH then",
     "elsif offset <= RETRY_DEPTH then",
     "flit held outside the receive window"),
    ("selective_replay", "ack_of_highest_received",
     "back.ack_next := rx_expected;",
     "back.ack_next := rx_next_seen;",
     "acknowledge ahead of delivery"),
    ("selective_replay", "idle_shows_one_more",
     "note_next(f.id, false);",
     "note_next(f.id + 1, false);",
     'invariant "highest number seen was sent" failed'),
    ("selective_replay", "drain_keeps_entry",
     "  rx_held[rx_row(0)] := false;\n",
     "",
     'invariant "held flits inside the receive window" failed'),
    ("selective_replay", "acknowledged_not_skipped",
     "      skip_acknowledged();\n",
     "",
     "replay of a number outside the retry window"),
    ("selective_replay", "duplicate_moves_next_seen",
     "if ahead <= RETRY_DEPTH &",
     "if ahead < SEQ_MOD &",
     "next number misread across the wrap"),
    ("selective_replay", "ack_only_with_nak",
     "      free_acknowledged(advance);",
     "      if b.nak then free_acknowledged(advance); endif;",
     'liveness property "every packet delivered and acknowledged" violated'),
    ("selective_replay", "timer_run_takes_held",
     "  queue_nak(0, run_length(0), true);",
     "  queue_nak(0, run_length(0) + (run_length(0) < rx_offset(rx_next_seen) ? 1 : 0), true);",
     "NAK run requests a number that is not missing"),
    ("selective_replay", "found_run_from_e",
     "queue_nak(start, count, false);",
     "queue_nak(0, start + count, false);",
     "NAK run requests a number that is not missing"),
    ("selective_replay", "arrival_at_held_e_delivered",
     "          if rx_held[rx_row(0)] then",
     "          if false then",
     'invariant "held flits inside the receive window" failed'),
    ("selective_replay", "stale_run_not_clipped",
     "  if ahead < sent then\n    first := run.first;\n"
     "    count := (run.count < sent - ahead) ? run.count : sent - ahead;\n",
     "  if true then\n    first := run.first;\n    count := run.count;\n",
     "NAK run outside the retry window"),
]


def run_fault(build, model, name, old, new, expected):
    text = (MODEL_DIR / f"{model}.m").read_text()
    if text.count(old) != 1:
        return f"original text found {text.count(old)} times"
    stem = build / f"fault_{model}_{name}"
    stem.with_suffix(".m").write_text(text.replace(old, new))
    subprocess.run(["rumur", str(stem.with_suffix(".m")), "--threads",
                    THREADS, "--output", str(stem.with_suffix(".c"))],
                   check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["cc", "-O2", "-mcx16", "-o", str(stem),
                    str(stem.with_suffix(".c")), "-lpthread"], check=True)
    result = subprocess.run([str(stem)], capture_output=True, text=True,
                            timeout=TIMEOUT_S)
    if result.returncode == 0:
        return "not caught"
    if expected not in result.stdout + result.stderr:
        return "caught by another check"
    return None


def main():
    build = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/model")
    build.mkdir(parents=True, exist_ok=True)
    failures = 0
    for model, name, old, new, expected in FAULTS:
        problem = run_fault(build, model, name, old, new, expected)
        print(f"{model:16} {name:28} {'caught' if problem is None else problem}",
              flush=True)
        failures += problem is not None
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
