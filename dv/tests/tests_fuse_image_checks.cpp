// ============================================================================
// tests_fuse_image_checks.cpp : boot load of malformed fuse images
// ============================================================================
#include <cstdint>
#include <vector>

#include "../../sw/smb_regs.h"
#include "Vsmb_top.h"
#include "apb_checked.h"
#include "repair_util.h"
#include "runner.h"
#include "tb.h"

namespace {

constexpr uint64_t kBootWait = 20000;

RepairFields row_fields(int row) {
    RepairFields f;
    f.row_en[0] = true;
    f.row[0] = row;
    return f;
}

RepairFields column_fields(int io) {
    RepairFields f;
    f.col_en[0] = true;
    f.col[0] = io;
    return f;
}

// header, records and a check word that matches them
std::vector<uint32_t> image_of(const std::vector<FuseRecord>& records) { return fuse_encode_records(records); }

// check word again after a record word was changed
void reseal(std::vector<uint32_t>& image, int records) { image.back() = fuse_check_word(image, records); }

// The model must reject the image for the expected reason, then the boot
// load must reject it as well: repair_ready with repair_error, no record
// taken and no repair on the pins.
void boot_rejected(Tb& tb, TestCtx& ctx, const std::vector<uint32_t>& image, FuseCheck reason, bool check_image) {
    const FuseCheck model = fuse_decode(fuse_layout_of(tb), image).check;
    if (!ctx.check(model == reason, "the model reads the image as %s, expected %s", fuse_check_name(model),
                   fuse_check_name(reason)))
        return;

    tb.fuse().blank();
    tb.fuse().preload(0, image);
    fuse_reset(tb);
    tb.tick(3);
    if (!ctx.check(wait_repair_ready(tb, kBootWait), "repair_ready did not rise after the boot load")) return;

    ctx.check(tb.dut().repair_error, "repair_error low after a %s image", fuse_check_name(reason));
    const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
    ctx.check((status & SMB_ST_REPAIR_READY) && (status & SMB_ST_REPAIR_ERROR),
              "STATUS 0x%08x, expected REPAIR_READY and REPAIR_ERROR", status);
    const uint32_t fuse = apb_read_ok(tb, ctx, SMB_FUSE_STATUS, "FUSE_STATUS");
    const uint32_t mask = SMB_FST_BUSY | SMB_FST_BOOT_ERR | (check_image ? SMB_FST_IMAGE : 0u);
    const uint32_t want = SMB_FST_BOOT_ERR | (check_image ? SMB_FST_IMAGE : 0u);
    ctx.check((fuse & mask) == want, "FUSE_STATUS 0x%08x, expected BOOT_ERR%s and not BUSY", fuse,
              check_image ? ", IMAGE" : "");
    ctx.check(SMB_FST_RECORDS(fuse) == 0, "FUSE_STATUS.RECORDS %u after a rejected image", SMB_FST_RECORDS(fuse));
    check_pins(tb, ctx, std::vector<RepairFields>(size_t(num_repairable(tb))), "after a rejected image");
}

}  // namespace

// ============================================================================
// Record checks
// ============================================================================
SMB_TEST(fuse_boot_record_not_repairable, CFG_REDUCED) {
    // the first instance past shape B is of shape C
    const int inst_c = tb.num_of(Shape::A) + tb.num_of(Shape::B);
    const std::vector<uint32_t> image = image_of({{0, row_fields(5)}, {inst_c, column_fields(3)}});
    boot_rejected(tb, ctx, image, FuseCheck::BadOrder, true);
}

SMB_TEST(fuse_boot_record_reserved_bits, CFG_REDUCED) {
    std::vector<uint32_t> image = image_of({{1, row_fields(9)}});
    image[1] |= 1u << 28;
    reseal(image, 1);
    boot_rejected(tb, ctx, image, FuseCheck::BadReserved, true);
}

SMB_TEST(fuse_boot_record_second_word, CFG_REDUCED) {
    std::vector<uint32_t> image = image_of({{1, row_fields(9)}, {2, column_fields(4)}});
    image[4] |= 1u << 12;
    reseal(image, 2);
    boot_rejected(tb, ctx, image, FuseCheck::BadReserved, true);
}

SMB_TEST(fuse_boot_records_descending, CFG_REDUCED) {
    const int last_a = tb.num_of(Shape::A) - 1;
    const std::vector<uint32_t> image = image_of({{last_a, row_fields(17)}, {1, column_fields(6)}});
    boot_rejected(tb, ctx, image, FuseCheck::BadOrder, true);
}

// A second record after the last repairable instance is never read, so it is
// the count that the walk must find short.
SMB_TEST(fuse_boot_record_past_last_instance, CFG_REDUCED) {
    const int last = num_repairable(tb) - 1;
    const std::vector<uint32_t> image = image_of({{last, row_fields(3)}, {last, column_fields(2)}});
    boot_rejected(tb, ctx, image, FuseCheck::BadOrder, true);
}

// ============================================================================
// Header read that is never answered
// ============================================================================
SMB_TEST(fuse_boot_header_timeout, CFG_REDUCED) {
    const std::vector<uint32_t> image = image_of({{0, row_fields(5)}});
    tb.fuse().blank();
    tb.fuse().preload(0, image);
    tb.fuse().set_silent(0, true);
    tb.fuse().clear_activity();
    fuse_reset(tb);
    tb.tick(3);
    if (!ctx.check(wait_repair_ready(tb, kBootWait), "repair_ready did not rise after an unanswered header read"))
        return;

    ctx.check(tb.fuse().read_count() == 1, "%llu fuse reads after an unanswered header read, expected 1",
              (unsigned long long)tb.fuse().read_count());
    ctx.check(tb.dut().repair_error, "repair_error low after an unanswered header read");
    const uint32_t fuse = apb_read_ok(tb, ctx, SMB_FUSE_STATUS, "FUSE_STATUS");
    ctx.check((fuse & (SMB_FST_BUSY | SMB_FST_BOOT_ERR)) == SMB_FST_BOOT_ERR,
              "FUSE_STATUS 0x%08x, expected BOOT_ERR and not BUSY", fuse);
    check_pins(tb, ctx, std::vector<RepairFields>(size_t(num_repairable(tb))), "after a header time-out");
}
