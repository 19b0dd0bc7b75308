-F common/common.f
-F ed/ed.f
-F re/motion/motion.f
-F top/top.f
