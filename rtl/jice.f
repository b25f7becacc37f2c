-f rtl/pkg.f
-f rtl/common.f
-f rtl/aes/aes.f
-f rtl/ghash/ghash.f
-f rtl/tag/tag.f
-f rtl/cmac/cmac.f
-f rtl/core/core.f
-f rtl/inline/inline.f
-f rtl/dma/dma.f
-f rtl/regs/regs.f
-f rtl/sched/sched.f
-f rtl/fmt/fmt.f
-f rtl/ctx/ctx.f
-f rtl/top/top.f
